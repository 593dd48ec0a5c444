# ============================================================================
# Makefile  Lint, tests, elaboration, mutants, synthesis and layout
# ============================================================================

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS     += --no-builtin-rules --no-print-directory

# ============================================================================
# Design
# ============================================================================

BUILDS          := gmb_bf64 gmb_bf128
SYNTH_TOP       ?= gmb_bf128
TOP_FILE        := rtl/top/gmb_bf64.sv
COMMON_SOURCES  := rtl/gmb_pkg.sv $(sort $(wildcard rtl/common/*.sv))
COMMON_TOPS     := $(basename $(notdir $(sort $(wildcard rtl/common/*.sv))))
SIM_MODELS_LIST := rtl/sim_models.f
WAIVERS         := rtl/lint_waivers.vlt
SDC             := syn/constraints.sdc
LAYOUT_CONFIG   := syn/layout/config.mk

BUILD           := build
PYTHON          ?= python3
NPROC           := $(shell nproc)
TEST_ARGS       ?=
MUTANT_TIMEOUT  ?= 900

# ============================================================================
# PDK
# ============================================================================

FLOW_HOME       ?= /opt/orfs/flow
PLATFORM_DIR    := $(FLOW_HOME)/platforms/asap7
LIB_DIR         := $(PLATFORM_DIR)/lib/NLDM
CELL_MODELS     := $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
CLOCK_GATE_CELL := ICGx1_ASAP7_75t_R
MACROS          := fakeram_256x128 fakeram7_2048x39
MACRO_MODELS    := $(addprefix rtl/macros/,$(addsuffix .sv,$(MACROS)))
MACRO_LIBS      := $(addprefix $(LIB_DIR)/,$(addsuffix .lib,$(MACROS)))

# Slow corner, macros last
SLOW_LIBS       := $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                   $(MACRO_LIBS)

include tools/tools.mk

# Until the top level exists, lint and elaboration take the package and the
# shared wrappers alone.
ifneq ($(wildcard $(TOP_FILE)),)
CHECK_TOPS = $(BUILDS)
check_sources = -F rtl/$(1).f
else
CHECK_TOPS = $(COMMON_TOPS)
check_sources = $(COMMON_SOURCES)
endif

.PHONY: help lint lint-lists test test-four-state elab mutants mutants-ci mutants-draw \
        formal synth equiv pnr clean

help:
	@echo "make lint              Verilator and slang lint of each build"
	@echo "make test              cocotb tests of dv/ on the simulator"
	@echo "make test-four-state   wrapper tests in four states from X"
	@echo "make coverage          line and branch coverage of every test, 90 % over rtl/"
	@echo "make elab              synthesis elaboration check of each build"
	@echo "make mutants           every row of the mutant table"
	@echo "make formal            every proof job under formal/"
	@echo "make mutants-ci        rows of the units in dv/mutants/ci_units.txt"
	@echo "make mutants-draw      append N drawn rows to the mutant table"
	@echo "make synth             synthesis of $(SYNTH_TOP) at the slow corner"
	@echo "make equiv             equivalence of the synthesized netlist"
	@echo "make pnr               layout of $(SYNTH_TOP) and equivalence of the result"

# ============================================================================
# Lint
# ============================================================================

# Every source under rtl/ but the macro models must be in both build lists.
lint-lists:
	@for list in $(addprefix rtl/,$(addsuffix .f,$(BUILDS))) $(SIM_MODELS_LIST); do \
	    test -f $$list || { echo "error: $$list is missing" >&2; exit 1; }; \
	    sed -e 's://.*$$::' -e '/^[[:space:]]*$$/d' $$list | while read -r entry; do \
	        test -f rtl/$$entry || { echo "error: $$list names rtl/$$entry, which does not exist" >&2; exit 1; }; \
	    done; \
	done
	@for source in $$(find rtl -name '*.sv' ! -path 'rtl/macros/*' | sort); do \
	    for list in $(addprefix rtl/,$(addsuffix .f,$(BUILDS))); do \
	        sed -e 's://.*$$::' $$list | grep -qx "[[:space:]]*$${source#rtl/}[[:space:]]*" || \
	            { echo "error: $$source is not listed in $$list" >&2; exit 1; }; \
	    done; \
	done

lint: lint-lists
	@command -v verilator >/dev/null || { echo "error: verilator is not on PATH" >&2; exit 1; }
	@command -v slang >/dev/null || { echo "error: slang is not on PATH" >&2; exit 1; }
	@$(if $(wildcard $(TOP_FILE)),echo "lint: builds $(CHECK_TOPS)",echo "lint: $(TOP_FILE) is absent, so only the package and shared wrappers are linted: $(CHECK_TOPS)")
	@for top in $(CHECK_TOPS); do \
	    echo "lint: $$top, Verilator"; \
	    verilator --lint-only -Wall $(WAIVERS) --top-module $$top \
	        $(call check_sources,$$top) -F $(SIM_MODELS_LIST); \
	    echo "lint: $$top, slang"; \
	    slang -q -Wextra -Werror --top $$top \
	        $(call check_sources,$$top) -F $(SIM_MODELS_LIST); \
	done
	@echo "lint: passed"

# ============================================================================
# Tests
# ============================================================================

# Each test file builds its own toplevel once, under build/sim/.
test:
	@$(PYTHON) -c 'import cocotb, cocotb_tools.runner, pytest' || { echo "error: cocotb or pytest is not installed" >&2; exit 1; }
	@command -v verilator >/dev/null || { echo "error: verilator is not on PATH" >&2; exit 1; }
	PYTHONPATH=dv $(PYTHON) -m pytest -p no:cacheprovider -q -rfEs $(TEST_ARGS) dv

# The wrapper harness again, in four states from X, where the X checks of
# the assertions take effect.
test-four-state:
	@$(call FOUR_STATE_RUN,tb_common,test_common,dv/unit/tb_common.f,$(BUILD)/four_state/tb_common,$(abspath dv/unit):$(abspath dv))

# ============================================================================
# Coverage
# ============================================================================

# Every cocotb test under dv/ runs again with line and branch points, in
# builds of its own under build/coverage. A failed test still leaves its data
# and is listed by the report, so pytest's status 1 does not stop the target.
COVERAGE_DIR     := $(BUILD)/coverage
COVERAGE_MINIMUM := 90

.PHONY: coverage

coverage:
	@$(PYTHON) -c 'import cocotb, cocotb_tools.runner, pytest' || { echo "error: cocotb or pytest is not installed" >&2; exit 1; }
	@command -v verilator_coverage >/dev/null || { echo "error: verilator_coverage is not on PATH" >&2; exit 1; }
	rm -rf $(COVERAGE_DIR)
	GMB_COVERAGE_DIR=$(abspath $(COVERAGE_DIR)) PYTHONPATH=dv:dv/coverage \
	    $(PYTHON) -m pytest -p no:cacheprovider -p coverage_plugin -q -rfEs \
	    --junitxml=$(COVERAGE_DIR)/tests.xml $(TEST_ARGS) dv || test $$? -eq 1
	$(PYTHON) dv/coverage/coverage_report.py --data $(COVERAGE_DIR) --minimum $(COVERAGE_MINIMUM)

# ============================================================================
# Elaboration
# ============================================================================

elab: lint-lists
	@mkdir -p $(BUILD)/elab
	@$(if $(wildcard $(TOP_FILE)),echo "elab: builds $(CHECK_TOPS)",echo "elab: $(TOP_FILE) is absent, so only the package and shared wrappers are read: $(CHECK_TOPS)")
	@for top in $(CHECK_TOPS); do \
	    echo "elab: $$top"; \
	    $(call ELAB_CHECK,$$top,$(call check_sources,$$top),$(BUILD)/elab/$$top.log); \
	done
	@echo "elab: passed"

# ============================================================================
# Mutants
# ============================================================================

mutants:
	$(PYTHON) dv/mutants/run.py --timeout $(MUTANT_TIMEOUT)

mutants-ci:
	$(PYTHON) dv/mutants/run.py --timeout $(MUTANT_TIMEOUT) --units dv/mutants/ci_units.txt

mutants-draw:
	@test -n "$(N)" || { echo "error: give the number of rows, as in make mutants-draw N=30" >&2; exit 1; }
	$(PYTHON) dv/mutants/draw.py --count $(N)

# ============================================================================
# Formal
# ============================================================================

# The jobs run side by side. A job passes only when SymbiYosys returns 0,
# so a failed, undecided or timed-out proof fails the target.
FORMAL_JOBS := $(basename $(notdir $(sort $(wildcard formal/*.sby))))

formal:
	@command -v sby >/dev/null || { echo "error: sby is not on PATH" >&2; exit 1; }
	@test -n "$(FORMAL_JOBS)" || { echo "error: no proof jobs under formal/" >&2; exit 1; }
	@mkdir -p $(BUILD)/formal
	@pids=""; \
	for job in $(FORMAL_JOBS); do \
	    sby -f -d $(BUILD)/formal/$$job formal/$$job.sby > $(BUILD)/formal/$$job.log 2>&1 & \
	    pids="$$pids $$!:$$job"; \
	done; \
	status=0; \
	for entry in $$pids; do \
	    if wait $${entry%%:*}; then echo "formal: $${entry#*:} passed"; \
	    else echo "formal: $${entry#*:} failed or undecided, see $(BUILD)/formal/$${entry#*:}.log" >&2; status=1; fi; \
	done; \
	exit $$status

# ============================================================================
# Synthesis and layout
# ============================================================================

# A single unit can be taken alone, as in SYNTH_TOP=gmb_sync_fifo
# SYNTH_LIST=rtl/gmb_bf128.f.
SYNTH_LIST     ?= rtl/$(SYNTH_TOP).f
SYNTH_DIR      := $(BUILD)/synth/$(SYNTH_TOP)
NETLIST        := $(SYNTH_DIR)/$(SYNTH_TOP).v
LAYOUT_DIR     := $(BUILD)/pnr/$(SYNTH_TOP)
LAYOUT_NETLIST := $(LAYOUT_DIR)/results/asap7/$(SYNTH_TOP)/base/6_final.v

# $(call LAYOUT_CHECK,reports,logs)
# The final report must hold its timing sections with no negative setup or
# hold figure, and the last detailed-route pass must end with no violation.
LAYOUT_CHECK = \
    report=$(1)/6_finish.rpt; \
    test -s $$report || { echo "error: $$report is missing" >&2; exit 1; }; \
    for section in 'finish report_tns' 'finish report_wns' 'finish report_worst_slack'; do \
        grep -q "$$section" $$report || { echo "error: $$report lacks '$$section'" >&2; exit 1; }; \
    done; \
    ! grep -nE '^(tns|wns|worst slack)[^0-9-]*-[0-9.]*[1-9]' $$report || { echo "error: negative slack in $$report" >&2; exit 1; }; \
    for kind in setup hold; do \
        count=$$(grep -E "^$$kind violation count [0-9]+" $$report | grep -oE '[0-9]+$$'); \
        test -n "$$count" || { echo "error: $$report gives no $$kind violation count" >&2; exit 1; }; \
        test "$$count" -eq 0 || { echo "error: $$count $$kind violations in $$report" >&2; exit 1; }; \
    done; \
    route_log=$(2)/5_2_route.log; \
    test -s $$route_log || { echo "error: $$route_log is missing" >&2; exit 1; }; \
    violations=$$(grep -oE 'Number of violations = [0-9]+' $$route_log | tail -1 | grep -oE '[0-9]+$$'); \
    test -n "$$violations" || { echo "error: $$route_log gives no violation count" >&2; exit 1; }; \
    test "$$violations" -eq 0 || { echo "error: $$violations routing violations" >&2; exit 1; }; \
    echo "layout: no negative slack, no setup or hold violation, no routing violation"

synth: lint-lists
	@$(call SYNTH_RUN,$(SYNTH_TOP),$(SYNTH_LIST),$(SYNTH_DIR))

equiv:
	@test -s $(NETLIST) || { echo "error: $(NETLIST) is missing, run make synth" >&2; exit 1; }
	@$(call EQUIV_RUN,$(SYNTH_TOP),$(NETLIST),$(SYNTH_DIR),$(BUILD)/equiv/$(SYNTH_TOP)/synth)

pnr: synth
	@$(call LAYOUT_RUN,$(SYNTH_TOP),$(NETLIST),$(LAYOUT_DIR))
	@$(call LAYOUT_CHECK,$(LAYOUT_DIR)/reports/asap7/$(SYNTH_TOP)/base,$(LAYOUT_DIR)/logs/asap7/$(SYNTH_TOP)/base)
	@$(PYTHON) syn/layout/results.py --layout-dir $(BUILD)/pnr --check $(SYNTH_TOP)
	@$(call EQUIV_RUN,$(SYNTH_TOP),$(LAYOUT_NETLIST),$(SYNTH_DIR),$(BUILD)/equiv/$(SYNTH_TOP)/layout)

.PHONY: pnr-equiv pnr-results

# Equivalence of a routed netlist alone, also where the layout missed
pnr-equiv:
	@test -s $(LAYOUT_NETLIST) || { echo "error: $(LAYOUT_NETLIST) is missing, run make pnr" >&2; exit 1; }
	@$(call EQUIV_RUN,$(SYNTH_TOP),$(LAYOUT_NETLIST),$(SYNTH_DIR),$(BUILD)/equiv/$(SYNTH_TOP)/layout)

# Figures of every unit laid out so far
pnr-results:
	@$(PYTHON) syn/layout/results.py --layout-dir $(BUILD)/pnr

clean:
	rm -rf $(BUILD)
