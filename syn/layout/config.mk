# ============================================================================
# config.mk  ASAP7 layout settings of the stock flow
# ============================================================================

export PLATFORM        = asap7
export DESIGN_NAME    ?= gmb_bf128
export DESIGN_NICKNAME = $(DESIGN_NAME)

LAYOUT_HOME           := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_HOME          := $(abspath $(LAYOUT_HOME)/../..)

# Both builds list the same sources; the top is chosen by DESIGN_NAME.
export VERILOG_FILES   = $(addprefix $(PROJECT_HOME)/rtl/,$(shell sed -e 's://.*$$::' $(PROJECT_HOME)/rtl/gmb_bf128.f))
export SDC_FILE        = $(PROJECT_HOME)/syn/constraints.sdc

# ============================================================================
# Macros
# ============================================================================

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib

# The fakeram macros have no GDS view.
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# ============================================================================
# Corners
# ============================================================================

export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    = 0.55
export TNS_END_PERCENT  = 100

# A unit alone has far more ports for its size than a block with pads, so
# the pins take every track of the edge, not every second one.
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks

# ============================================================================
# Hierarchy
# ============================================================================

# A unit whose synthesis kept its parts is laid out with them kept, so that
# the routed netlist has the same modules and can be proved part by part.
ifneq ($(strip $(SYNTH_KEEP_MODULES)),)
export SYNTH_HIERARCHICAL    = 1
export OPENROAD_HIERARCHICAL = 1
endif

# ============================================================================
# Hooks
# ============================================================================

export PRE_FLOORPLAN_TCL     = $(LAYOUT_HOME)/floorplan_pre.tcl
export POST_FLOORPLAN_TCL    = $(LAYOUT_HOME)/floorplan_post.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_HOME)/final_figures.tcl

# ============================================================================
# Units
# ============================================================================

# The two register-table macros are 166.6 um tall, more than the side of the
# core at 40 % utilization.
ifeq ($(DESIGN_NAME),gmb_regs)
export CORE_UTILIZATION = 25
endif

# Hold missed by 3.66 ps at the fast corner after routing with no margin
# in the window controller (15 registers that hold their value through
# their own enable, worst extensions_r[2][316]), and with 10 ps in hand the
# repair after global routing stopped at its buffer limit with -13.0 ps
# left, so it keeps the margin and may use buffers up to 40 % of the
# instances.
HOLD_BUFFER_UNITS = gmb_window_ctrl

ifneq ($(filter $(DESIGN_NAME),$(HOLD_BUFFER_UNITS)),)
export HOLD_SLACK_MARGIN    = 10
export HOLD_BUFFER_PERCENT  = 40
export PRE_CTS_TCL          = $(LAYOUT_HOME)/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LAYOUT_HOME)/hold_repair.tcl
endif

# The corrector is laid out with its line store. The 40 macros spread its
# clock tree over a core of about 590 um, 555 ps to 578 ps deep at the slow
# corner, so every input path needs about 400 ps of hold delay against the
# 150 ps minimum input delay. The store laid out alone put its registers
# about 400 ps behind the macros when its tree was left free, so the tree is
# kept to 100 ps of skew through a hook of the router's own in tools/. The
# repair after clock-tree synthesis inserts about 25,000 hold buffers, so it
# may use up to 60 % of the instances. With 10 ps of hold in hand, hold missed by 3.40 ps at the slow
# corner on the input FIFO (i_chain_value[32] to mem_r[6][32]), and with
# 20 ps the padded paths from i_desc into the plan's kept fields missed
# setup by 27.00 ps, so the repair keeps 15 ps in hand.
ifeq ($(DESIGN_NAME),gmb_artifact_corrector)
export CLOCK_SKEW_LIMIT     = 100
export CLOCK_SKEW_HOOK      = $(PROJECT_HOME)/tools/clock_skew.tcl
export HOLD_SLACK_MARGIN    = 15
export HOLD_BUFFER_PERCENT  = 60
export PRE_CTS_TCL          = $(LAYOUT_HOME)/pre_cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LAYOUT_HOME)/hold_repair.tcl
endif

# The window controller has 5,655 pins, which the edge of its core at 40 %
# utilization does not hold.
ifeq ($(DESIGN_NAME),gmb_window_ctrl)
export CORE_UTILIZATION = 30
endif

# Hold missed by under 1.3 ps at the fast corner after routing with no
# margin in these units, so their hold repair keeps 10 ps in hand: the
# slice by 0.89 ps (read scheduler, b_position_r to c_position_r, both
# behind the compute clock gate), the delay generator by 1.29 ps (four
# endpoints), the output DMA by 0.58 ps, the ingress lane by 0.47 ps
# (o_word[102] through its own enable) and the sequencer by 0.44 ps (two
# endpoints, the record check's wide_r[88] to its multiplier's
# carry_r[88]).
HOLD_MARGIN_UNITS = gmb_slice gmb_delay_gen gmb_output_dma gmb_ingress_lane gmb_sequencer

ifneq ($(filter $(DESIGN_NAME),$(HOLD_MARGIN_UNITS)),)
export HOLD_SLACK_MARGIN = 10
endif
