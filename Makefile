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
MUTANT_ARGS     ?=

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

# Fast corner, the same cells
FAST_LIBS       := $(subst _SS_,_FF_,$(SLOW_LIBS))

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

.PHONY: help lint lint-lists test test-four-state elab mutants mutants-ci mutants-draw mutants-relocate \
        formal synth synth-margin synth-reset equiv equiv-whole equiv-units pnr pnr-equiv pnr-dsec pnr-fast-hold pnr-results clean

help:
	@echo "make lint              Verilator and slang lint of each build"
	@echo "make test              cocotb tests of dv/ on the simulator"
	@echo "make test-four-state   wrapper and line engine tests from X, three top-level cases from a random state, four states"
	@echo "make four-state-top_gmb_bf64-from-x  the top-level case of gmb_bf64 from X, four states (not in CI)"
	@echo "make coverage          line and branch coverage and cover points of the make test runs, 90 % of rtl/ and of every module file"
	@echo "make elab              synthesis elaboration check of each build"
	@echo "make mutants           every row of the mutant table"
	@echo "make formal            every proof job under formal/"
	@echo "make mutants-ci        rows of the units in dv/mutants/ci_units.txt"
	@echo "make mutants-draw      append N drawn rows to the mutant table (UNITS= limits the folders, SINCE= to changed lines)"
	@echo "make mutants-relocate  give rows whose line moved its new place in the table"
	@echo "make synth             synthesis of $(SYNTH_TOP) at the slow corner"
	@echo "make synth-margin      the same with SYNTH_MARGIN ps more clock uncertainty, in build/synth_margin"
	@echo "make borders           border paths between units laid out apart against the border budgets, in $(BORDER_BUILD)"
	@echo "make synth-reset       reset from i_rst_n timed through a buffer tree in each build, both corners"
	@echo "make equiv             equivalence of $(SYNTH_TOP), part by part for the builds"
	@echo "make equiv-whole       equivalence of the netlist of make synth, part by part where parts are kept"
	@echo "make test-netlist      two top-level cases (RF and IQ) on the synthesized gmb_bf64 (sign-off, not in CI)"
	@echo "make test-netlist-reset  synthesized gmb_bf64 from X: control outputs known after a reset of 1 and of 16 cycles (sign-off)"
	@echo "make pnr               layout, fast-corner hold and equivalence of every unit of PNR_UNITS, and their table"
	@echo "make pnr SYNTH_TOP=U   the same for unit U alone"
	@echo "make pnr-equiv         equivalence of the routed netlist of $(SYNTH_TOP) alone"
	@echo "make pnr-dsec          routed netlist of $(SYNTH_TOP) against its synthesized netlist, by induction"
	@echo "make pnr-fast-hold     fast-corner hold of the routed $(SYNTH_TOP) with every arc of the fast cells"
	@echo "make pnr-results       table of every laid-out unit under build/pnr"
	@echo "make activity          switching activity of an RF and an IQ transmit, in build/activity"
	@echo "make power             power of each laid-out unit in both transmits"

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

# Every toplevel is compiled once, under build/sim/, with line and branch
# points, and its tests run side by side on every core. The same runs leave
# the coverage data that make coverage reads, in build/coverage/.
COVERAGE_DIR     := $(BUILD)/coverage
COVERAGE_MINIMUM := 90
TEST_JOBS        ?= $(NPROC)
TEST_RESULTS     := $(COVERAGE_DIR)/tests.xml

test:
	@$(PYTHON) -c 'import cocotb, cocotb_tools.runner, pytest, xdist' || { echo "error: cocotb, pytest or pytest-xdist is not installed" >&2; exit 1; }
	@command -v verilator >/dev/null || { echo "error: verilator is not on PATH" >&2; exit 1; }
	rm -rf $(COVERAGE_DIR) $(BUILD)/sim/*/runs
	GMB_COVERAGE_DIR=$(abspath $(COVERAGE_DIR)) PYTHONPATH=dv $(PYTHON) -m pytest -p no:cacheprovider -q -rfEsxX \
	    -n $(TEST_JOBS) --dist load --durations=15 --junitxml=$(TEST_RESULTS) $(TEST_ARGS) dv

# The wrapper and line engine harnesses, one top-level case of each build
# and a long handover stop of the small build, with the bound property
# checkers, again on the four-state simulator. The harnesses run from X,
# where the X checks of the assertions take effect. The top-level cases
# start the design from a random state and must leave reset with it.
FOUR_STATE_CASE ?= stream_late_4
FOUR_STATE_SEED ?= 20261220

FOUR_STATE_RUNS := tb_common tb_line_engine $(addprefix top_,$(BUILDS)) top_gmb_bf64_stop_over_windows

# Every run goes ahead when another fails, and each leaves its result in
# build/four_state/<run>.result.
test-four-state:
	@mkdir -p $(BUILD)/four_state && rm -f $(BUILD)/four_state/*.result
	@status=0; \
	for run in $(FOUR_STATE_RUNS); do \
	    if $(MAKE) four-state-$$run; then echo passed > $(BUILD)/four_state/$$run.result; \
	    else echo failed > $(BUILD)/four_state/$$run.result; echo "four-state: $$run failed" >&2; status=1; fi; \
	done; \
	passed=$$( (grep -lx passed $(BUILD)/four_state/*.result || true) | wc -l); \
	echo "four-state: $$passed passed, $$(( $(words $(FOUR_STATE_RUNS)) - passed )) failed"; \
	exit $$status

.PHONY: $(addprefix four-state-,$(FOUR_STATE_RUNS)) four-state-top_gmb_bf64-from-x

four-state-tb_common:
	@$(call FOUR_STATE_RUN,tb_common,test_common,dv/unit/tb_common.f,$(BUILD)/four_state/tb_common,$(abspath dv/unit):$(abspath dv))

four-state-tb_line_engine:
	@$(call FOUR_STATE_RUN,tb_line_engine,test_line_engine,dv/unit/tb_line_engine.f,$(BUILD)/four_state/tb_line_engine,$(abspath dv/unit):$(abspath dv))

$(BUILD)/four_state/lists/top_%.f: FORCE
	@mkdir -p $(dir $@)
	PYTHONPATH=dv $(PYTHON) dv/simulation.py $* > $@

four-state-top_gmb_bf64: $(BUILD)/four_state/lists/top_gmb_bf64.f
	@export COCOTB_TEST_FILTER='test_top\.$(FOUR_STATE_CASE)$$' GMB_TB_BUILD=gmb_bf64; \
	    $(call FOUR_STATE_RUN,gmb_tb_top,test_top,$<,$(BUILD)/four_state/top_gmb_bf64,$(abspath dv/top):$(abspath dv),$(call FOUR_STATE_RANDOM,gmb_bf64,$(FOUR_STATE_SEED)))

# The same case from X rather than from a random state, so that a control
# register read before its first load shows up as unknown. It runs outside
# test-four-state.
four-state-top_gmb_bf64-from-x: $(BUILD)/four_state/lists/top_gmb_bf64.f
	@export COCOTB_TEST_FILTER='test_top\.$(FOUR_STATE_CASE)$$' GMB_TB_BUILD=gmb_bf64; \
	    $(call FOUR_STATE_RUN,gmb_tb_top,test_top,$<,$(BUILD)/four_state/top_gmb_bf64_from_x,$(abspath dv/top):$(abspath dv))

# A handover stop held over two windows, so that the abandonments and wakes
# find the engines and accumulators full with their outputs held
four-state-top_gmb_bf64_stop_over_windows: $(BUILD)/four_state/lists/top_gmb_bf64.f
	@export COCOTB_TEST_FILTER='test_top_power\.stop_over_windows$$' GMB_TB_BUILD=gmb_bf64; \
	    $(call FOUR_STATE_RUN,gmb_tb_top,test_top_power,$<,$(BUILD)/four_state/top_gmb_bf64_stop_over_windows,$(abspath dv/top):$(abspath dv),$(call FOUR_STATE_RANDOM,gmb_bf64,$(FOUR_STATE_SEED)))

four-state-top_gmb_bf128: $(BUILD)/four_state/lists/top_gmb_bf128.f
	@export COCOTB_TEST_FILTER='test_top_large\.full_width_transmit$$' GMB_TB_BUILD=gmb_bf128; \
	    $(call FOUR_STATE_RUN,gmb_tb_top,test_top_large,$<,$(BUILD)/four_state/top_gmb_bf128,$(abspath dv/top):$(abspath dv),$(call FOUR_STATE_RANDOM,gmb_bf128,$(FOUR_STATE_SEED)) -DGMB_TB_LARGE=1)

.PHONY: FORCE
FORCE:

# ============================================================================
# Coverage
# ============================================================================

# Line and branch coverage of the last make test, which runs first when it
# has left no results. Failed tests are listed by the report, and their
# data is partial.
.PHONY: coverage

coverage:
	@command -v verilator_coverage >/dev/null || { echo "error: verilator_coverage is not on PATH" >&2; exit 1; }
	@test -s $(TEST_RESULTS) || $(MAKE) test
	$(PYTHON) dv/coverage/coverage_report.py --data $(COVERAGE_DIR) --builds $(BUILD)/sim --minimum $(COVERAGE_MINIMUM)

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
	$(PYTHON) dv/mutants/run.py --timeout $(MUTANT_TIMEOUT) $(MUTANT_ARGS)

# Rows whose line moved get its new place in the table
mutants-relocate:
	$(PYTHON) dv/mutants/run.py --relocate

mutants-ci:
	$(PYTHON) dv/mutants/run.py --timeout $(MUTANT_TIMEOUT) --units dv/mutants/ci_units.txt

mutants-draw:
	@test -n "$(N)" || { echo "error: give the number of rows, as in make mutants-draw N=30" >&2; exit 1; }
	$(PYTHON) dv/mutants/draw.py --count $(N) $(if $(UNITS),--units $(UNITS)) $(if $(SINCE),--changed-since $(SINCE)) \
	    $(if $(EXCLUDE),--exclude $(EXCLUDE))

# ============================================================================
# Formal
# ============================================================================

# Each job reads the package with the reduced sizes of formal/reduced_sizes.tsv,
# written to build/formal/packages/<job>/ before the run. The jobs run side
# by side, at most one per core. A job passes only when SymbiYosys returns
# 0, so a failed, undecided or timed-out proof fails the target. The
# processor time of a job includes its solver.
FORMAL_JOBS     := $(basename $(notdir $(sort $(wildcard formal/*.sby))))
FORMAL_PACKAGES := $(abspath $(BUILD)/formal/packages)
FORMAL_AT_ONCE  ?= $(NPROC)

formal:
	@command -v sby >/dev/null || { echo "error: sby is not on PATH" >&2; exit 1; }
	@test -n "$(FORMAL_JOBS)" || { echo "error: no proof jobs under formal/" >&2; exit 1; }
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/*.result
	@for job in $(FORMAL_JOBS); do \
	    $(PYTHON) formal/reduce_package.py $$job $(FORMAL_PACKAGES)/$$job/gmb_pkg.sv || exit 1; \
	done
	@status=0; \
	printf '%s\n' $(FORMAL_JOBS) | GMB_FORMAL_PACKAGES=$(FORMAL_PACKAGES) xargs -P $(FORMAL_AT_ONCE) -I{} \
	    bash -c 'start=$$SECONDS; TIMEFORMAT=%0U+%0S; \
	        if { time sby -f -d $(BUILD)/formal/{} formal/{}.sby > $(BUILD)/formal/{}.log 2>&1; } 2> $(BUILD)/formal/{}.time; \
	        then echo passed > $(BUILD)/formal/{}.result; \
	            echo "formal: {} passed in $$((SECONDS - start)) s, $$(( $$(cat $(BUILD)/formal/{}.time) )) s of processor time"; \
	        else echo failed > $(BUILD)/formal/{}.result; \
	            echo "formal: {} failed, undecided or timed out after $$((SECONDS - start)) s, see $(BUILD)/formal/{}.log" >&2; \
	            grep -h "summary\|DONE" $(BUILD)/formal/{}.log | tail -6 >&2; exit 1; fi' \
	    || status=$$?; \
	passed=$$( (grep -lx passed $(BUILD)/formal/*.result 2>/dev/null || true) | wc -l); \
	echo "formal: $$passed passed, $$(( $(words $(FORMAL_JOBS)) - passed )) failed"; \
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
LAYOUT_REPORTS := $(LAYOUT_DIR)/reports/asap7/$(SYNTH_TOP)/base
FAST_HOLD_SCRIPT := syn/layout/fast_hold.tcl
FAST_HOLD_REPORT := $(LAYOUT_REPORTS)/6_fast_hold.rpt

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

# $(call FAST_HOLD_CHECK,report)
FAST_HOLD_CHECK = \
    report=$(1); \
    slack=$$(grep -oE '^fast corner hold worst slack -?[0-9.]+$$' $$report | grep -oE '[-0-9.]+$$'); \
    count=$$(grep -oE '^fast corner hold violation count [0-9]+$$' $$report | grep -oE '[0-9]+$$'); \
    test -n "$$slack" -a -n "$$count" || { echo "error: $$report lacks the fast-corner hold figures" >&2; exit 1; }; \
    test "$$count" -eq 0 -a "$${slack:0:1}" != "-" || { echo "error: fast-corner hold with every arc: worst $$slack ps, $$count endpoints" >&2; exit 1; }; \
    echo "layout: fast-corner hold with every arc met, worst $$slack ps"

# Parts kept whole through synthesis and layout. The routed netlist of such
# a unit is proved part by part, each part against the same module of the
# RTL, and the unit's own logic with its parts as black boxes.
DELAY_GEN_PARTS := gmb_depth_start gmb_tx_recursion gmb_aperture_weight gmb_sync_fifo \
                   gmb_offset_gen gmb_knot_schedule gmb_radicand gmb_sqrt_engine gmb_offset_interp
KEEP_gmb_delay_gen := $(DELAY_GEN_PARTS)
KEEP_gmb_slice     := gmb_ingress_lane gmb_sample_buffer gmb_delay_gen $(DELAY_GEN_PARTS) \
                      gmb_line_engine gmb_slice_acc
SYNTH_KEEP         ?= $(KEEP_$(SYNTH_TOP))

synth: lint-lists
	@$(call SYNTH_RUN,$(SYNTH_TOP),$(SYNTH_LIST),$(SYNTH_DIR),$(SYNTH_KEEP))

# Margin run
# SYNTH_MARGIN adds that many ps of clock uncertainty in a copy of the SDC
# in the build folder, so that the report lists every endpoint with less
# slack than that. Its netlist goes to a folder of its own and is never used
# for layout or sign-off. The product constraints are left unchanged.
SYNTH_MARGIN     ?= 50
MARGIN_DIR       := $(BUILD)/synth_margin/$(SYNTH_TOP)
MARGIN_SDC       := $(MARGIN_DIR)/constraints.sdc
PRODUCT_SDC      := $(SDC)

synth-margin: SDC := $(MARGIN_SDC)
synth-margin: lint-lists
	@mkdir -p $(MARGIN_DIR)
	@{ cat $(PRODUCT_SDC); echo; \
	   echo "set_clock_uncertainty [expr {\$$clock_uncertainty + $(SYNTH_MARGIN)}] [all_clocks]"; \
	 } > $(MARGIN_SDC)
	@$(call SYNTH_RUN,$(SYNTH_TOP),$(SYNTH_LIST),$(MARGIN_DIR))

# Borders of the units laid out apart
# The build is synthesized with every unit of BORDER_UNITS kept as a module,
# so that the top's glue is left as gates between them, and
# syn/unit_borders.py lists each path that has logic on both sides of a
# border and checks it against the border budgets of the SDC. The corrector
# is kept whole with its line store, as it is laid out. Every unit must also
# be in PNR_UNITS, which is checked before synthesis. The netlist is made
# again only when a source, the SDC, the synthesis script or the unit list
# changes.
BORDER_BUILD   ?= gmb_bf64
BORDER_UNITS   := gmb_regs gmb_window_ctrl gmb_sequencer gmb_ingress_front gmb_power_ctrl \
                  gmb_slice gmb_cascade_node gmb_artifact_corrector gmb_iq_demod gmb_output_dma
BORDER_DIR     := $(BUILD)/borders/$(BORDER_BUILD)
BORDER_NETLIST := $(BORDER_DIR)/$(BORDER_BUILD).v
BORDER_PASSED  := $(BORDER_DIR)/synth.passed
BORDER_LIST    := $(BORDER_DIR)/units.txt
BORDER_SOURCES := $(addprefix rtl/,$(shell sed -e 's://.*$$::' rtl/$(BORDER_BUILD).f 2>/dev/null))

.PHONY: borders

# Rewritten only when the unit list changes, so that the netlist follows it
$(BORDER_LIST): FORCE
	@test -z "$(filter-out $(PNR_UNITS),$(BORDER_UNITS))" || \
	    { echo "error: $(filter-out $(PNR_UNITS),$(BORDER_UNITS)) not laid out by make pnr" >&2; exit 1; }
	@mkdir -p $(@D)
	@echo "$(BORDER_UNITS)" | cmp -s - $@ || echo "$(BORDER_UNITS)" > $@

# The mark is written only after the synthesis log has passed its checks,
# because a netlist is already in place when a check of the log fails.
$(BORDER_PASSED): rtl/$(BORDER_BUILD).f $(BORDER_SOURCES) $(SDC) $(TOOLS_DIR)/synth.tcl $(TOOLS_DIR)/read_design.tcl \
                  $(BORDER_LIST)
	@rm -f $@
	@$(call SYNTH_RUN,$(BORDER_BUILD),rtl/$(BORDER_BUILD).f,$(BORDER_DIR),$(BORDER_UNITS))
	@touch $@

borders: lint-lists $(BORDER_PASSED)
	$(PYTHON) syn/unit_borders.py --netlist $(BORDER_NETLIST) --top $(BORDER_BUILD) \
	    --units $(BORDER_UNITS) --laid-out $(PNR_UNITS) --sdc $(SDC) --libs $(SLOW_LIBS) \
	    --report $(BORDER_DIR)/borders.txt

# Reset run
# Each build of RESET_BUILDS, one after the other, is synthesized with the
# reset timed and its buffer tree built, OpenSTA times hold on its netlist at
# the fast corner, and syn/reset_paths.py reads both reports.
# RESET_TO_LAYOUT=1 false-paths the reset as make synth does.
RESET_BUILDS    ?= $(BUILDS)
RESET_THREADS   ?= 4
RESET_TO_LAYOUT ?= 0
RESET_DIR       := $(BUILD)/synth_reset

synth-reset: lint-lists
	@for build in $(RESET_BUILDS); do \
	    $(call SYNTH_RESET_RUN,$$build,rtl/$$build.f,$(RESET_DIR)/$$build,$(RESET_THREADS),$(RESET_TO_LAYOUT)); \
	    RESET_TOP=$$build RESET_NETLIST=$(RESET_DIR)/$$build/$$build.v RESET_SDC=$(SDC) FAST_LIBS="$(FAST_LIBS)" \
	        sta -no_splash -exit syn/reset_hold.tcl > $(RESET_DIR)/$$build/hold.log 2>&1 || \
	        { echo "error: the hold run of $$build failed, see $(RESET_DIR)/$$build/hold.log" >&2; exit 1; }; \
	    $(PYTHON) syn/reset_paths.py $(RESET_DIR)/$$build/synth.log $(RESET_DIR)/$$build/hold.log; \
	done

# A build is proved unit by unit, because the checker does not decide a
# whole build within the memory of this machine. The delay generator and
# the offset generator are proved with their parts as black boxes, so the
# glue left holds the wiring of the top and the slices, the clock gates and
# their enables, and the top's sum of the issue counts. A part that does not
# depend on the slice index is proved once for all slices. equiv-whole still
# takes the netlist of make synth as one design.
EQUIV_BY_UNIT := gmb_bf64 gmb_bf128
EQUIV_UNITS   := gmb_regs gmb_window_ctrl gmb_sequencer gmb_ingress_front gmb_power_ctrl \
                 gmb_cascade_node gmb_corrector gmb_line_store gmb_iq_demod gmb_output_dma \
                 gmb_ingress_lane gmb_sample_buffer gmb_line_engine gmb_slice_acc \
                 gmb_delay_gen gmb_depth_start gmb_tx_recursion gmb_aperture_weight \
                 gmb_offset_gen gmb_knot_schedule gmb_radicand gmb_sqrt_engine gmb_offset_interp \
                 gmb_sync_fifo

# A FIFO of 24 entries, such as the delay generator's output queue, has a
# read pointer that can power up past its storage. The RTL reads zero
# there, but no proof from any power-up state has been run since it did, so
# the FIFO is proved from two cycles of reset.
EQUIV_FROM_RESET := gmb_sync_fifo

# $(call NETLIST_EQUIV,netlist,work folder)
# A unit whose parts are kept is proved part by part, else whole.
NETLIST_EQUIV = $(if $(strip $(SYNTH_KEEP)), \
    $(call EQUIV_UNITS_RUN,$(SYNTH_TOP),$(SYNTH_LIST),$(SYNTH_KEEP),$(2),$(1)), \
    $(call EQUIV_RUN,$(SYNTH_TOP),$(1),$(SYNTH_DIR),$(2)))

equiv: $(if $(filter $(SYNTH_TOP),$(EQUIV_BY_UNIT)),equiv-units,equiv-whole)

equiv-whole:
	@test -s $(NETLIST) || { echo "error: $(NETLIST) is missing, run make synth" >&2; exit 1; }
	@$(call NETLIST_EQUIV,$(NETLIST),$(BUILD)/equiv/$(SYNTH_TOP)/synth)

equiv-units: lint-lists
	@$(call EQUIV_UNITS_RUN,$(SYNTH_TOP),$(SYNTH_LIST),$(EQUIV_UNITS),$(BUILD)/equiv/$(SYNTH_TOP)/units)

# ============================================================================
# Layout
# ============================================================================

# make pnr alone lays out every unit of PNR_UNITS from the small build's
# list and writes the table of their figures. With SYNTH_TOP it lays out
# that unit alone. A unit that fails does not stop the others, and the
# target fails at the end if any did.
PNR_UNITS := gmb_cascade_node gmb_power_ctrl gmb_window_ctrl gmb_artifact_corrector gmb_sequencer \
             gmb_ingress_front gmb_regs gmb_iq_demod gmb_output_dma gmb_record_check \
             gmb_slice_acc gmb_line_engine gmb_sqrt_engine gmb_sample_buffer gmb_offset_gen \
             gmb_delay_gen gmb_slice
PNR_LIST  ?= rtl/gmb_bf64.f
PNR_JOBS  ?= 1
PNR_TABLE := $(BUILD)/pnr/results.rst
PNR_CHECKS = $(LAYOUT_DIR)/checks.txt

pnr: $(if $(filter file,$(origin SYNTH_TOP)),pnr-all,pnr-unit)

pnr-all: lint-lists
	@mkdir -p $(BUILD)/pnr
	@rm -f $(BUILD)/pnr/failed.txt
	@printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I{} bash -c \
	    'start=$$SECONDS; rm -rf $(BUILD)/pnr/{}; \
	    if $(MAKE) pnr-unit SYNTH_TOP={} SYNTH_LIST=$(PNR_LIST) > $(BUILD)/pnr/{}.log 2>&1; \
	    then echo "pnr: {} passed in $$((SECONDS - start)) s"; \
	    else echo {} >> $(BUILD)/pnr/failed.txt; \
	        echo "pnr: {} failed after $$((SECONDS - start)) s, see $(BUILD)/pnr/{}.log" >&2; fi'
	@$(PYTHON) syn/layout/results.py --layout-dir $(BUILD)/pnr --rst $(PNR_UNITS) > $(PNR_TABLE) || \
	    echo "error: the table lacks units whose reports are missing" >&2
	@cat $(PNR_TABLE)
	@! test -s $(BUILD)/pnr/failed.txt || \
	    { echo "error: failed units: $$(tr '\n' ' ' < $(BUILD)/pnr/failed.txt)" >&2; exit 1; }
	@echo "pnr: every unit passed, table in $(PNR_TABLE)"

# The layout must run to its end. The checks after it all run, so that a
# unit that misses one still gets every figure, and the target then fails.
pnr-unit: synth
	@$(call LAYOUT_RUN,$(SYNTH_TOP),$(NETLIST),$(LAYOUT_DIR),$(SYNTH_KEEP))
	@status=0; : > $(PNR_CHECKS); \
	if ( $(call LAYOUT_CHECK,$(LAYOUT_REPORTS),$(LAYOUT_DIR)/logs/asap7/$(SYNTH_TOP)/base) ); \
	then echo "layout met" >> $(PNR_CHECKS); else echo "layout missed" >> $(PNR_CHECKS); status=1; fi; \
	if ( $(call FAST_HOLD_RUN,$(dir $(LAYOUT_NETLIST)),$(FAST_HOLD_REPORT)) && \
	     $(call FAST_HOLD_CHECK,$(FAST_HOLD_REPORT)) ); \
	then echo "fast hold met" >> $(PNR_CHECKS); else echo "fast hold missed" >> $(PNR_CHECKS); status=1; fi; \
	if ( $(call NETLIST_EQUIV,$(LAYOUT_NETLIST),$(BUILD)/equiv/$(SYNTH_TOP)/layout) ); \
	then echo "equivalence proved" >> $(PNR_CHECKS); else echo "equivalence failed" >> $(PNR_CHECKS); status=1; fi; \
	$(PYTHON) syn/layout/results.py --layout-dir $(BUILD)/pnr --check $(SYNTH_TOP) || status=1; \
	exit $$status

.PHONY: pnr-all pnr-unit pnr-equiv pnr-fast-hold pnr-results

# Fast-corner hold of a routed unit with every arc of the fast cells
pnr-fast-hold:
	@test -s $(LAYOUT_NETLIST) || { echo "error: $(LAYOUT_NETLIST) is missing, run make pnr" >&2; exit 1; }
	@$(call FAST_HOLD_RUN,$(dir $(LAYOUT_NETLIST)),$(FAST_HOLD_REPORT))
	@$(call FAST_HOLD_CHECK,$(FAST_HOLD_REPORT))

# Equivalence of a routed netlist alone, also where the layout missed. Its
# outcome replaces that of the layout run in the table.
pnr-equiv:
	@test -s $(LAYOUT_NETLIST) || { echo "error: $(LAYOUT_NETLIST) is missing, run make pnr" >&2; exit 1; }
	@if ( $(call NETLIST_EQUIV,$(LAYOUT_NETLIST),$(BUILD)/equiv/$(SYNTH_TOP)/layout) ); \
	then result=proved; else result=failed; fi; \
	touch $(PNR_CHECKS); sed -i '/^equivalence /d' $(PNR_CHECKS); \
	echo "equivalence $$result" >> $(PNR_CHECKS); \
	test $$result = proved

# ============================================================================
# Routed against synthesized netlist
# ============================================================================

# The routed netlist is proved equal to the synthesized one by ABC's
# inductive sequential check. Both keep the same registers, which start
# from zero in both AIGER files, so induction pairs them quickly where the
# check against the RTL runs too long. The RTL side is then make equiv.
# Fill, tap and decap cells have no function and are deleted. A netlist
# with a macro or clock gate has a box, which the AIGER writer refuses, and
# the target then fails.
DSEC_DIR       := $(BUILD)/equiv/$(SYNTH_TOP)/dsec
DSEC_LIBS      := $(filter-out $(MACRO_LIBS),$(SLOW_LIBS))
DSEC_WALL      ?= 3600

# $(call NETLIST_AIGER,netlist,aiger file)
NETLIST_AIGER = yosys -q -l $(2).log -p ' \
    $(foreach lib,$(DSEC_LIBS),read_liberty -ignore_miss_func $(lib);) \
    read_verilog $(1); \
    hierarchy -check -top $(SYNTH_TOP); \
    delete t:TAPCELL* t:FILLER* t:DECAP*; \
    flatten -noscopeinfo; \
    setundef -init -zero; \
    setundef -undriven -zero; \
    opt_clean; \
    aigmap; \
    write_aiger -zinit -symbols $(2)'

.PHONY: pnr-dsec

pnr-dsec:
	@test -s $(NETLIST) || { echo "error: $(NETLIST) is missing, run make synth" >&2; exit 1; }
	@test -s $(LAYOUT_NETLIST) || { echo "error: $(LAYOUT_NETLIST) is missing, run make pnr" >&2; exit 1; }
	@command -v yosys-abc >/dev/null || { echo "error: yosys-abc is not on PATH" >&2; exit 1; }
	rm -rf $(DSEC_DIR) && mkdir -p $(DSEC_DIR)
	$(call NETLIST_AIGER,$(NETLIST),$(DSEC_DIR)/synthesized.aig)
	$(call NETLIST_AIGER,$(LAYOUT_NETLIST),$(DSEC_DIR)/routed.aig)
	start=$$SECONDS; \
	timeout $(DSEC_WALL) yosys-abc -c 'dsec -v $(DSEC_DIR)/synthesized.aig $(DSEC_DIR)/routed.aig' 2>&1 | tee $(DSEC_DIR)/dsec.log; \
	echo "dsec: $$((SECONDS - start)) s"; \
	grep -q '^Networks are equivalent' $(DSEC_DIR)/dsec.log || { echo "error: the routed netlist is not proved equal to the synthesized one" >&2; exit 1; }
	@echo "dsec: the routed $(SYNTH_TOP) is equal to its synthesized netlist"

# Figures of every unit laid out so far
pnr-results:
	@$(PYTHON) syn/layout/results.py --layout-dir $(BUILD)/pnr

# ============================================================================
# Netlist runs
# ============================================================================

# Sign-off runs on the netlist of make synth SYNTH_TOP=gmb_bf64, outside CI.
# The netlist's top module is renamed, so that the wrapper in dv/netlist/
# takes the RTL top's name and ports. The bound property checkers and the
# SRAM probe reach into RTL hierarchy that the netlist lacks, so they are
# left out.
NETLIST_BUILD       := gmb_bf64
NETLIST_FILE        := $(BUILD)/synth/$(NETLIST_BUILD)/$(NETLIST_BUILD).v
NETLIST_DIR         := $(BUILD)/netlist
NETLIST_RENAMED     := $(NETLIST_DIR)/$(NETLIST_BUILD)_gates.v
NETLIST_CASES       ?= test_top:stream_late_4 test_top_iq:iq24_decimation_2
NETLIST_JOBS        ?= 4
NETLIST_CELL_MODELS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
NETLIST_FLOP_MODELS := $(PLATFORM_DIR)/verilog/stdcell/dff.v
NETLIST_RESET_TB    := gmb_netlist_reset_tb
NETLIST_RESETS      ?= 1 16
NETLIST_RESET_FILES := rtl/gmb_pkg.sv $(NETLIST_RENAMED) dv/netlist/$(NETLIST_BUILD)_gates.sv \
                       $(NETLIST_CELL_MODELS) $(MACRO_MODELS) dv/netlist/$(NETLIST_RESET_TB).sv

.PHONY: test-netlist test-netlist-reset netlist-cell-models

$(NETLIST_RENAMED): $(NETLIST_FILE)
	@mkdir -p $(dir $@)
	@count=$$(grep -c '^module $(NETLIST_BUILD)(' $<); \
	test "$$count" -eq 1 || { echo "error: $< holds $$count modules $(NETLIST_BUILD), expected one" >&2; exit 1; }
	sed 's/^module $(NETLIST_BUILD)(/module $(NETLIST_BUILD)_gates(/' $< > $@

$(NETLIST_FILE):
	@echo "error: $@ is missing, run make synth SYNTH_TOP=$(NETLIST_BUILD)" >&2; exit 1

netlist-cell-models:
	@test -n "$(NETLIST_CELL_MODELS)" || { echo "error: no ASAP7 cell models in $(PLATFORM_DIR)/verilog/stdcell" >&2; exit 1; }
	@test -f $(NETLIST_FLOP_MODELS) || { echo "error: $(NETLIST_FLOP_MODELS) is missing" >&2; exit 1; }

# Top-level cases on the netlist, each given as test module and case, with
# Verilator's options and harness. Every case runs, and any that fails or
# leaves no result fails the target.
test-netlist: $(NETLIST_RENAMED) netlist-cell-models
	$(PYTHON) dv/netlist/netlist_sim.py --netlist $(NETLIST_RENAMED) --case $(NETLIST_CASES) \
	    --jobs $(NETLIST_JOBS) --compiler "$(NETLIST_COMPILER)" \
	    --flop-models $(NETLIST_FLOP_MODELS) --cell-models $(NETLIST_CELL_MODELS)

# Reset held, then every control output 0 or 1, from X in four states. Every
# output of the top must be named by the harness, as control or payload.
# Each reset length of NETLIST_RESETS, in cycles, runs in its own folder,
# the next one also after a failure, and a run passes only with the closing
# line of its own length.
test-netlist-reset: $(NETLIST_RENAMED) netlist-cell-models
	@$(PYTHON) dv/netlist/reset_ports.py --top $(TOP_FILE) --harness dv/netlist/$(NETLIST_RESET_TB).sv
	@test -n "$(strip $(NETLIST_RESETS))" || { echo "error: NETLIST_RESETS names no reset length" >&2; exit 1; }
	@failed=""; \
	for cycles in $(NETLIST_RESETS); do \
	    work=$(NETLIST_DIR)/reset_$$cycles; \
	    start=$$SECONDS; \
	    if ( $(call NETLIST_RESET_RUN,$(NETLIST_RESET_TB),$(NETLIST_RESET_FILES),$$work,RESET_CYCLES=$$cycles) ) && \
	        grep -Eq '^netlist-reset: [0-9]+ control outputs known in all [0-9]+ cycles after '"$$cycles"' reset cycles?$$' \
	            $$work/simulation.log; then \
	        echo "netlist-reset: $$cycles-cycle reset passes in $$((SECONDS - start)) s"; \
	    else \
	        echo "netlist-reset: $$cycles-cycle reset fails in $$((SECONDS - start)) s, see $$work/simulation.log"; \
	        failed="$$failed $$cycles"; \
	    fi; \
	done; \
	test -z "$$failed" || { echo "error: the reset harness failed or did not finish for reset lengths$$failed" >&2; exit 1; }

# ============================================================================
# Activity and power
# ============================================================================

# The switching activity of each transmit of the small build, from the
# trigger to the interrupt, is written by a traced build of its own under
# build/activity, so the test build is left alone. Each transmit is a
# top-level test case, named with the tag of its table columns.
ACTIVITY_DIR        := $(BUILD)/activity
ACTIVITY_TRANSMITS  := single_transmit:RF iq24_decimation_2:IQ
ACTIVITY_CASES      := $(foreach transmit,$(ACTIVITY_TRANSMITS),$(firstword $(subst :, ,$(transmit))))
POWER_DIR           := $(BUILD)/power
POWER_SCRIPT   := syn/layout/power.tcl

# Typical corner, macros last
POWER_LIBS     := $(LIB_DIR)/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
                  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
                  $(LIB_DIR)/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz \
                  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
                  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz \
                  $(MACRO_LIBS)

# Instance of each unit whose activity is read. The slice's units are
# those of slice 3, at the array centre, and the cascade node is that of
# slice 3 too, because the head node has a different parameter.
POWER_UNITS    ?= gmb_ingress_lane gmb_sample_buffer gmb_delay_gen gmb_line_engine \
                  gmb_slice_acc gmb_cascade_node gmb_artifact_corrector gmb_iq_demod \
                  gmb_output_dma gmb_regs gmb_sequencer gmb_window_ctrl \
                  gmb_ingress_front gmb_power_ctrl
POWER_TOP_SCOPE   := gmb_tb_top/u_dut/u_top
POWER_SLICE_SCOPE := $(POWER_TOP_SCOPE)/g_slice[3]/u_slice

POWER_SCOPE_gmb_regs          := $(POWER_TOP_SCOPE)/u_regs
POWER_SCOPE_gmb_window_ctrl   := $(POWER_TOP_SCOPE)/u_window_ctrl
POWER_SCOPE_gmb_sequencer     := $(POWER_TOP_SCOPE)/u_sequencer
POWER_SCOPE_gmb_ingress_front := $(POWER_TOP_SCOPE)/u_ingress_front
POWER_SCOPE_gmb_power_ctrl    := $(POWER_TOP_SCOPE)/u_power_ctrl
POWER_SCOPE_gmb_artifact_corrector := $(POWER_TOP_SCOPE)/u_corrector
POWER_SCOPE_gmb_iq_demod      := $(POWER_TOP_SCOPE)/u_iq_demod
POWER_SCOPE_gmb_output_dma    := $(POWER_TOP_SCOPE)/u_output_dma
POWER_SCOPE_gmb_cascade_node  := $(POWER_TOP_SCOPE)/g_slice[3]/u_cascade_node
POWER_SCOPE_gmb_ingress_lane  := $(POWER_SLICE_SCOPE)/u_lane
POWER_SCOPE_gmb_sample_buffer := $(POWER_SLICE_SCOPE)/u_buffer
POWER_SCOPE_gmb_delay_gen     := $(POWER_SLICE_SCOPE)/u_delay_gen
POWER_SCOPE_gmb_line_engine   := $(POWER_SLICE_SCOPE)/g_line[0]/u_engine
POWER_SCOPE_gmb_slice_acc     := $(POWER_SLICE_SCOPE)/u_acc

.PHONY: activity power

activity:
	$(PYTHON) dv/activity/activity.py --jobs 2 --output-dir $(ACTIVITY_DIR) $(ACTIVITY_CASES)

# Every unit of POWER_UNITS must have been laid out by make pnr, and is
# read with the activity of every transmit. A missing layout, activity
# file, report or report section fails the target.
power:
	@for transmit in $(ACTIVITY_CASES); do \
	    for file in $(ACTIVITY_DIR)/$$transmit.vcd $(ACTIVITY_DIR)/$$transmit.span; do \
	        test -s $$file || { echo "error: $$file is missing, run make activity" >&2; exit 1; }; \
	    done; \
	done
	@for unit in $(POWER_UNITS); do \
	    test -s $(BUILD)/pnr/$$unit/results/asap7/$$unit/base/6_final.v || \
	        { echo "error: $$unit has no routed netlist, run make pnr SYNTH_TOP=$$unit" >&2; exit 1; }; \
	done
	@rm -rf $(POWER_DIR)
	@$(foreach transmit,$(ACTIVITY_CASES),$(foreach unit,$(POWER_UNITS),echo "power: $(unit), $(transmit)"; \
	    $(call POWER_RUN,$(unit),$(BUILD)/pnr/$(unit)/results/asap7/$(unit)/base,$(ACTIVITY_DIR)/$(transmit).vcd,$(ACTIVITY_DIR)/$(transmit).span,$(POWER_SCOPE_$(unit)),$(POWER_DIR)/$(transmit)/$(unit).rpt);))
	$(PYTHON) syn/layout/power_table.py --reports $(POWER_DIR) --activity $(ACTIVITY_DIR) \
	    $(addprefix --transmit ,$(ACTIVITY_TRANSMITS)) $(POWER_UNITS) | tee $(POWER_DIR)/table.rst

clean:
	rm -rf $(BUILD)
