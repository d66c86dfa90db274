# ============================================================================
# config.mk  OpenROAD flow settings for one unit on ASAP7
# ============================================================================

AUD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
AUD_UNIT ?= aud_top
AUD_SIZE ?=

export PLATFORM         = asap7
export DESIGN_NAME      = $(AUD_UNIT)
export DESIGN_NICKNAME  = $(AUD_UNIT)

# ============================================================================
# Sources and constraints
# ============================================================================

export VERILOG_FILES    = $(addprefix $(AUD_ROOT)/,$(shell sed -e 's|//.*||' -e '/^\s*$$/d' \
                            $(AUD_ROOT)/rtl/$(AUD_UNIT).f))
export VERILOG_DEFINES  = -DAUD_RAM_MACROS $(addprefix -D,$(AUD_SIZE))
export SDC_FILE         = $(AUD_ROOT)/syn/aud_top.sdc

# The netlist of make synth is taken in place of the flow's own synthesis
export SYNTH_NETLIST_FILES ?= $(AUD_ROOT)/build/synth/$(AUD_UNIT).v

# ============================================================================
# RAM macros
# ============================================================================

# Copies of the macro views with the M4 supply rails kept clear of the pins,
# written by syn/macro_views.py, because the PDK's own views leave no clean
# route into pins that line up with a rail.
AUD_MACRO_LEF_DIR ?= $(AUD_ROOT)/build/pnr/lef
export ADDITIONAL_LEFS  = $(sort $(wildcard $(AUD_MACRO_LEF_DIR)/fakeram7_*.lef) \
                                 $(wildcard $(AUD_MACRO_LEF_DIR)/fakeregfile_*.lef))
export ADDITIONAL_LIBS  = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib) \
                                 $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib))
export MACRO_PLACE_HALO = 10 4
export GDS_ALLOW_EMPTY  = fake.*

# ============================================================================
# Corners
# ============================================================================

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export HOLD_SLACK_MARGIN = 35

# ============================================================================
# Reset timing
# ============================================================================

# The constraints leave the reset input untimed until placement, because its
# net is not buffered before then. Every stage from the resizer on reads
# those constraints again, so each one takes the reset back into timing.
RESET_TIMING_TCL                 = $(AUD_ROOT)/syn/reset_timing.tcl
export PRE_RESIZE_TCL                   = $(RESET_TIMING_TCL)
export PRE_DETAIL_PLACE_TCL             = $(RESET_TIMING_TCL)
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(RESET_TIMING_TCL)
export PRE_CTS_TCL                      = $(RESET_TIMING_TCL)

# ============================================================================
# Hold repair
# ============================================================================

export POST_CTS_TCL                     = $(AUD_ROOT)/syn/post_cts.tcl

# ============================================================================
# Reports
# ============================================================================

export POST_FINAL_REPORT_TCL            = $(AUD_ROOT)/syn/signoff.tcl
