# ============================================================================
# tools.mk  Command lines of gatesyn, laypnr, Poppy and eqcheck
# ============================================================================

# Set by the Makefile before the include: PYTHON, NPROC, FLOW_HOME,
# SLOW_LIBS, MACROS, MACRO_MODELS, CELL_MODELS, CLOCK_GATE_CELL,
# LAYOUT_CONFIG and SDC.

TOOLS_DIR     := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
SYNTH_EXE     := gatesyn
ROUTER_EXE    := laypnr
SIMULATOR_EXE := poppy
EQUIV_EXE     := eqcheck

comma         := ,
empty         :=
space         := $(empty) $(empty)

# Stop with a message when a program is missing
require_tool = command -v $(1) >/dev/null || { echo "error: $(1) is not on PATH" >&2; exit 1; }

# ============================================================================
# Elaboration check
# ============================================================================

# $(call ELAB_CHECK,top,sources,log)
# Latches, combinational loops and undriven or multiply driven nets are
# refused, and any refusal ends the run with a nonzero status. The clock-gate
# cell and the macros are read from their models as black boxes.
ELAB_CHECK = $(call require_tool,$(SYNTH_EXE)); \
    $(SYNTH_EXE) lint --top $(1) --rules chip --no-latches \
        --blackbox $(CLOCK_GATE_CELL) \
        $(foreach macro,$(MACROS),--blackbox $(macro)) \
        --ours $(CELL_MODELS) \
        $(foreach model,$(MACRO_MODELS),--ours $(model)) \
        $(2) 2>&1 | tee $(3)

# ============================================================================
# Four-state simulation
# ============================================================================

# $(call FOUR_STATE_RUN,toplevel,test module,file list,work folder,python path[,options])
# cocotb on the four-state simulator, started from X. A failed assertion
# ends the simulator with status 1, but a failed cocotb test does not, so
# the results file is read as well. The caller exports any further
# variables of the test, such as COCOTB_TEST_FILTER.
FOUR_STATE_RUN = $(call require_tool,$(SIMULATOR_EXE)); \
    rm -rf $(4) && mkdir -p $(4) && \
    python_bin=$$($(PYTHON) -c 'import sys; print(sys.executable)') && \
    libpython=$$($(PYTHON) -c 'import find_libpython; print(find_libpython.find_libpython())') && \
    cd $(4) && \
    GPI_USERS="$$libpython;$$(cocotb-config --pygpi-entry-point)" \
    PYGPI_PYTHON_BIN=$$python_bin \
    PYTHONPATH=$(5) \
    COCOTB_TEST_MODULES=$(2) \
    COCOTB_TOPLEVEL=$(1) \
    TOPLEVEL_LANG=verilog \
    COCOTB_RESULTS_FILE=results.xml \
    $(SIMULATOR_EXE) sim --timescale 1ns/1ps \
        -vpi $$(cocotb-config --lib-name-path vpi icarus) \
        --top $(1) $(6) -F $(abspath $(3)) 2>&1 | tee simulation.log && \
    $(PYTHON) -c 'import sys, xml.etree.ElementTree as tree; \
cases = list(tree.parse("results.xml").iter("testcase")); \
failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]; \
print(f"four-state: failed cases {failed}" if failed else "four-state: no case failed"); \
print(f"four-state: {len(cases) - len(failed)} passed, {len(failed)} failed"); \
sys.exit(0 if cases and not failed else 1)'

# $(call FOUR_STATE_RANDOM,module,seed)
# Options that start every register of the module from a random value in
# place of X, drawn from the seed, so the run is checked from reset with a
# random initial state.
FOUR_STATE_RANDOM = --two-state=random:$(2) --two-state-module $(1)

# ============================================================================
# Synthesis
# ============================================================================

# $(call SYNTH_RUN,top,file list,output folder,modules kept)
# The modules kept stay in the netlist with the names and ports of the text.
SYNTH_RUN = $(call require_tool,$(SYNTH_EXE)); \
    mkdir -p $(3); \
    $(SYNTH_EXE) $(TOOLS_DIR)/synth.tcl $(1) $(2) $(SDC) $(3) $(NPROC) \
        "$(strip $(4))" $(SLOW_LIBS) 2>&1 | tee $(3)/synth.log; \
    $(call SYNTH_LOG_CHECK,$(3)/synth.log); \
    test -s $(3)/$(1).v || { echo "error: no netlist in $(3)" >&2; exit 1; }

# $(call SYNTH_RESET_RUN,top,file list,output folder,threads,reset to layout)
# The reset estimate of synth_reset.tcl, with the reset timed unless the last
# argument is 1.
SYNTH_RESET_RUN = $(call require_tool,$(SYNTH_EXE)); \
    mkdir -p $(3); \
    $(SYNTH_EXE) $(TOOLS_DIR)/synth_reset.tcl $(1) $(2) $(SDC) $(3) $(4) $(5) \
        $(SLOW_LIBS) 2>&1 | tee $(3)/synth.log > /dev/null; \
    ! grep -n 'SDC-002\|^ERROR' $(3)/synth.log || { echo "error: $(3)/synth.log has failed constraints or errors" >&2; exit 1; }; \
    test -s $(3)/$(1).v || { echo "error: no netlist in $(3)" >&2; exit 1; }

# An SDC line that could not run is only a warning in synthesis, so it is
# made fatal here. The report sections must all be present.
SYNTH_LOG_CHECK = \
    ! grep -n 'SDC-002\|^ERROR' $(1) || { echo "error: $(1) has failed constraints or errors" >&2; exit 1; }; \
    for section in '^worst slack' '^total negative slack' '^wns ' '^tns ' '^cells '; do \
        grep -q "$$section" $(1) || { echo "error: $(1) lacks '$$section'" >&2; exit 1; }; \
    done; \
    sed -n '/^register to register$$/,/^end of register to register$$/p' $(1) | grep -q '^Endpoint' || \
        { echo "error: $(1) lists no register-to-register endpoint" >&2; exit 1; }

# ============================================================================
# Equivalence
# ============================================================================

# $(call EQUIV_RUN,top,netlist,synthesis folder,work folder)
# The checker refuses inputs in its own folder and paths through links, so
# the inputs are copied one folder below the real work folder. Every clock
# port of the reference (i_*clk) is listed. A unit with several clocks, such
# as the sample buffer with its recording and compute clocks, needs the
# control rule off, and glitches and crossings then go unchecked.
# With EQUIV_RESET set, both designs start from EQUIV_RESET_CYCLES ticks of
# that active-low reset rather than from any power-up state. The checker
# asks for it where it finds no relation between the registers of a large
# unit without it.
EQUIV_WALL         ?= 3600
EQUIV_RESET        ?=
EQUIV_RESET_CYCLES ?= 2
EQUIV_CLOCKS = $$(grep -oE '^\s*input\s+i_[a-z_]*clk\s*;' $(1) | grep -oE 'i_[a-z_]*clk' | sort -u)
EQUIV_RUN = $(call require_tool,$(EQUIV_EXE)); \
    clocks="$(call EQUIV_CLOCKS,$(3)/$(1).ref.v)"; \
    test -n "$$clocks" || { echo "error: no clock port in $(3)/$(1).ref.v" >&2; exit 1; }; \
    clock_list=$$(printf "'%s', " $$clocks | sed 's/, $$//'); \
    rm -rf $(4) && mkdir -p $(4)/in && \
    cp $(2) $(4)/in/netlist.v && \
    cp $(3)/$(1).ref.v $(3)/$(1).ref.v.boxes $(4)/in/ && \
    cp -r $(3)/stages $(4)/in/stages && \
    { echo "input_paths:"; \
      echo "  - ['in/$(1).ref.v', 'in/$(1).ref.v.boxes']"; \
      echo "  - ['in/netlist.v', 'in/$(1).ref.v.boxes']"; \
      echo "verilog_design1_top: '$(1)'"; \
      echo "verilog_design2_top: '$(1)'"; \
      echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(SLOW_LIBS),'$(lib)'))]"; \
      echo "mode: replace"; \
      echo "golden_x: free"; \
      echo "coarse_cells: true"; \
      echo "clock: [$$clock_list]"; \
      test $$(echo $$clocks | wc -w) -eq 1 || echo "control_rule: off"; \
      $(if $(EQUIV_RESET),echo "reset: {$(EQUIV_RESET): 0}"; echo "reset_cycles: $(EQUIV_RESET_CYCLES)";) \
      echo "hints: ['in/stages']"; \
      echo "budget_wall_s: $(EQUIV_WALL)"; \
      echo "report_json: 'report.json'"; \
    } > $(4)/job.yaml && \
    cd $(4) && $(EQUIV_EXE) --config job.yaml 2>&1 | tee equiv.log

# ============================================================================
# Layout
# ============================================================================

# $(call LAYOUT_RUN,top,netlist,work folder,modules kept)
# The router runs the stock flow from the synthesized netlist. The netlist
# and SDC are placed as the flow's synthesis results and passed with -o, or
# every call of make would redo every stage. The work folder is emptied
# first, because the stages left from an older netlist would otherwise count
# as up to date. Where modules are kept, the hook of the floorplan sources
# keep_module_ports.tcl, so that no step gives them new ports.
LAYOUT_RESULTS = $(3)/results/asap7/$(1)/base
LAYOUT_RUN = $(call require_tool,$(ROUTER_EXE)); \
    rm -rf $(3) && \
    mkdir -p $(LAYOUT_RESULTS) && \
    cp $(2) $(LAYOUT_RESULTS)/1_2_yosys.v && \
    cp $(SDC) $(LAYOUT_RESULTS)/1_2_yosys.sdc && \
    $(if $(strip $(4)),LAYOUT_SETTINGS_TCL=$(abspath $(TOOLS_DIR)/keep_module_ports.tcl)) \
    $(MAKE) -f $(FLOW_HOME)/Makefile \
        DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) \
        DESIGN_NAME=$(1) \
        WORK_HOME=$(abspath $(3)) \
        FLOW_HOME=$(FLOW_HOME) \
        OPENROAD_EXE=$$(command -v $(ROUTER_EXE)) \
        SYNTH_NETLIST_FILES=$(abspath $(2)) \
        NUM_CORES=$(NPROC) \
        $(if $(strip $(4)),SYNTH_KEEP_MODULES="$(strip $(4))") \
        -o $(abspath $(LAYOUT_RESULTS))/1_2_yosys.v \
        -o $(abspath $(LAYOUT_RESULTS))/1_2_yosys.sdc \
        finish

# ============================================================================
# Equivalence unit by unit
# ============================================================================

# $(call EQUIV_UNITS_RUN,top,file list,part modules,work folder[,netlist])
# A design too large to prove whole is proved in parts. Each part is
# proved against its own RTL with the parts below it as black boxes named
# by their parameters, under every parameter set that its instances carry.
# Without a netlist each part is synthesized alone and that netlist is
# proved, starting with the top over all parts (the glue). With a netlist
# that keeps the parts, such as a routed one, each of its modules is proved.
# Every part is also synthesized alone so that its stages guide the check.
# Any part that is not proved equivalent fails the run, also one that ends
# undecided.
EQUIV_UNIT_JOBS   ?= 1
EQUIV_UNIT_BUDGET ?= 1800
EQUIV_UNIT_THREADS = $$(( $(NPROC) / $(EQUIV_UNIT_JOBS) > 0 ? $(NPROC) / $(EQUIV_UNIT_JOBS) : 1 ))
EQUIV_UNITS_RUN = $(call require_tool,$(SYNTH_EXE)); $(call require_tool,$(EQUIV_EXE)); \
    mkdir -p $(4) && \
    $(PYTHON) $(TOOLS_DIR)/equiv_units.py --top $(1) --list $(2) --units "$(strip $(3))" --sdc $(SDC) \
        --work $(4) $(if $(5),--netlist $(abspath $(5))) --jobs $(EQUIV_UNIT_JOBS) \
        --threads $(EQUIV_UNIT_THREADS) --budget $(EQUIV_UNIT_BUDGET) $(if $(EQUIV_ONLY),--only "$(EQUIV_ONLY)") \
        $(if $(strip $(EQUIV_FROM_RESET)),--from-reset "$(strip $(EQUIV_FROM_RESET))" --reset i_rst_n \
            --reset-cycles $(EQUIV_RESET_CYCLES)) \
        --libs $(SLOW_LIBS) 2>&1 | tee $(4)/equiv_units.log

# ============================================================================
# Netlist from X
# ============================================================================

# $(call NETLIST_RESET_RUN,top,sources,work folder[,parameters])
# The synthesized netlist with the kit's cell models, timing checks off, in
# four states from X. Parameters of the top are given as NAME=VALUE, and
# one that the top lacks is an error. The harness ends the simulator with
# status 1 on any error.
NETLIST_RESET_RUN = $(call require_tool,$(SIMULATOR_EXE)); \
    rm -rf $(3) && mkdir -p $(3) && \
    sources="$(foreach source,$(2),$(abspath $(source)))" && \
    cd $(3) && $(SIMULATOR_EXE) sim -nospecify --timescale 1ns/1ps --top $(1) \
        $(foreach parameter,$(4),-G $(parameter)) $$sources 2>&1 | tee simulation.log

# Verilator's options and C++ harness for a netlist, taken by the
# simulator's own compiler. Verilator had not finished reading the small
# build's netlist after 20 minutes and 8.6 GB, where this compiler built it
# in under 7 minutes. It follows Verilator where Verilator parts from the
# standard, as the testbench expects. NETLIST_COMPILER=verilator selects
# Verilator itself.
NETLIST_COMPILER ?= $(SIMULATOR_EXE) verilate --poppy-as-verilator

# ============================================================================
# Power
# ============================================================================

# $(call POWER_RUN,top,layout results folder,activity file,span file,scope,report)
# The router reads the routed netlist, its parasitics and the activity of
# one instance of the unit, and writes report_power at the corner of
# POWER_LIBS (syn/layout/power.tcl). A Tcl error ends it with status 1.
POWER_RUN = $(call require_tool,$(ROUTER_EXE)); \
    mkdir -p $(dir $(6)) && rm -f $(6) && \
    POWER_TOP=$(1) \
    POWER_NETLIST=$(2)/6_final.v \
    POWER_SDC=$(SDC) \
    POWER_SPEF=$(2)/6_final.spef \
    POWER_LIBS="$(POWER_LIBS)" \
    POWER_ACTIVITY=$(abspath $(3)) \
    POWER_SPAN=$(abspath $(4)) \
    POWER_SCOPE='$(5)' \
    POWER_REPORT=$(abspath $(6)) \
    $(ROUTER_EXE) -threads 2 -no_splash -exit $(POWER_SCRIPT) > $(basename $(6)).log 2>&1 || \
        { tail -20 $(basename $(6)).log >&2; echo "error: power run of $(1) failed, see $(basename $(6)).log" >&2; exit 1; }

# ============================================================================
# Fast-corner hold with every arc
# ============================================================================

# $(call FAST_HOLD_RUN,results folder,report)
# The router times the routed unit again with the fast-corner cells linked
# alone, so that no arc of those cells is passed by. The Makefile sets
# FAST_LIBS and FAST_HOLD_SCRIPT.
FAST_HOLD_RUN = $(call require_tool,$(ROUTER_EXE)); \
    LAYOUT_RESULTS=$(abspath $(1)) \
    LAYOUT_SDC=$(abspath $(SDC)) \
    FAST_LIBS="$(FAST_LIBS)" \
    FAST_HOLD_REPORT=$(abspath $(2)) \
    $(ROUTER_EXE) -no_init -exit $(abspath $(FAST_HOLD_SCRIPT)) 2>&1 | tee $(basename $(2)).log
