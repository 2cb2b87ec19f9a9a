# Layout configuration

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# Design, taken whole or one unit at a time from the synthesized netlist
export DESIGN_NAME     ?= wr_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM        = ihp-sg13g2
export SDC_FILE        = $(SYN_DIR)wr_top.sdc

# Corners
export CORNERS = slow fast

# SRAM macros that the netlist instantiates
SRAM_REF    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(sort $(shell grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' $(SYNTH_NETLIST_FILES) 2>/dev/null))
export ADDITIONAL_LEFS      += $(foreach macro,$(SRAM_MACROS),$(SRAM_REF)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_REF)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_REF)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach macro,$(SRAM_MACROS),$(SRAM_REF)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS       += $(foreach macro,$(SRAM_MACROS),$(SRAM_REF)/gds/$(macro).gds)

# Floorplan and power grid
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO ?= 20 20
export PDN_TCL          = $(SYN_DIR)pdn.tcl

# Widen the macro halo of wr_acqbuf to 40 um. With 20 um the detailed route left shorts
# in the narrow gap where the corners of two SRAM macros of the ring meet.
ifeq ($(DESIGN_NAME),wr_acqbuf)
export MACRO_PLACE_HALO = 40 40
endif

# Make the core of wr_node wider than high. Its one SRAM macro (256 x 64) is 784 um wide, and the
# square core that 40 % utilization gives it is 576 um wide, so the floorplan cannot place the macro.
ifeq ($(DESIGN_NAME),wr_node)
export CORE_ASPECT_RATIO = 0.4
endif

# Timing repair
export HOLD_SLACK_MARGIN  = 0.2
export SETUP_SLACK_MARGIN = 0.0
export TNS_END_PERCENT    = 100
export PRE_CTS_TCL        = $(SYN_DIR)pre_cts.tcl

# Raise the hold margin of the whole block to 0.3 ns. With 0.2 ns the data inputs of the
# burst RAM macro in wr_ctx, one gate after s2_event, miss hold at the slow corner by the open timer.
ifeq ($(DESIGN_NAME),wr_top)
export HOLD_SLACK_MARGIN = 0.3
endif

# Fill with filler cells alone, because the decap cells break rule M1.b
export USE_FILL   = 1
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
