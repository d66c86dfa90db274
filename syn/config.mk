# ============================================================================
# config.mk  OpenROAD flow settings for aud_top on ASAP7
# ============================================================================

AUD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM         = asap7
export DESIGN_NAME      = aud_top
export DESIGN_NICKNAME  = aud_top

# ============================================================================
# Sources and constraints
# ============================================================================

export VERILOG_FILES    = $(addprefix $(AUD_ROOT)/,$(shell sed -e 's|//.*||' -e '/^\s*$$/d' \
                            $(AUD_ROOT)/rtl/aud_top.f))
export VERILOG_DEFINES  = -DAUD_RAM_MACROS
export SDC_FILE         = $(AUD_ROOT)/syn/aud_top.sdc

# The netlist of make synth is taken in place of the flow's own synthesis
export SYNTH_NETLIST_FILES ?= $(AUD_ROOT)/build/synth/aud_top.v

# ============================================================================
# RAM macros
# ============================================================================

export ADDITIONAL_LEFS  = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef) \
                                 $(wildcard $(PLATFORM_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS  = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib) \
                                 $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib))
export MACRO_PLACE_HALO = 2 2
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

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.60
export HOLD_SLACK_MARGIN = 10
