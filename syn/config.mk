# =============================================================================
# config.mk : layout settings of each controller block on ASAP7
# =============================================================================

SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM          = asap7
export DESIGN_NAME      ?= vd_arb
export DESIGN_NICKNAME   = $(DESIGN_NAME)
export SDC_FILE          = $(SYN_HOME)/vd_ddrc.sdc

# The flow asks for sources even though it is given the synthesized netlist
export VERILOG_FILES     = $(SYN_HOME)/../rtl/vd_ddrc.sv

# -----------------------------------------------------------------------------
# Libraries and corners
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY   = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 45

# Blocks with many ports and little logic are sized by their pins, which need
# a die edge of about 0.12 um each on M4 and M5
ifeq ($(DESIGN_NAME),vd_map)
  export CORE_UTILIZATION = 7
else ifeq ($(DESIGN_NAME),vd_ref)
  export CORE_UTILIZATION = 5
else ifeq ($(DESIGN_NAME),vd_pwr)
  export CORE_UTILIZATION = 4
else ifeq ($(DESIGN_NAME),vd_init)
  export CORE_UTILIZATION = 8
else ifeq ($(DESIGN_NAME),vd_dfi)
  export CORE_UTILIZATION = 30
else ifeq ($(DESIGN_NAME),vd_dp)
  export CORE_UTILIZATION = 14
endif

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 10
export TNS_END_PERCENT    = 100
