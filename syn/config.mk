# =============================================================================
# config.mk : layout settings of one unit of the engine
# =============================================================================

# The unit is named on the make command line (FHC_UNIT=fhc_regs) and is laid
# out as its own top with the constraints of the full engine.

FHC_UNIT ?= fhc_mulaw_enc
FHC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

FHC_UNITS := fhc_ingress fhc_prb_exponent fhc_bfp_bank fhc_mulaw_enc \
             fhc_modcomp fhc_inline_check fhc_select_pack fhc_regs

ifeq ($(filter $(FHC_UNIT),$(FHC_UNITS)),)
  $(error FHC_UNIT must be one of: $(FHC_UNITS))
endif

# =============================================================================
# Design
# =============================================================================

export PLATFORM          = asap7
export DESIGN_NAME       = $(FHC_UNIT)
export DESIGN_NICKNAME   = $(FHC_UNIT)

export VERILOG_FILES     = $(addprefix $(FHC_ROOT)/,$(shell cat $(FHC_ROOT)/rtl/fhc.f))
export VERILOG_DEFINES   = -DFHC_RAM_MACROS
export SDC_FILE          = $(FHC_ROOT)/syn/fhc_top.sdc

# The unit is synthesized ahead of the flow from the same sources and define
FHC_NETLIST ?= $(FHC_ROOT)/build/pnr/$(FHC_UNIT)/synth/$(FHC_UNIT).v
export SYNTH_NETLIST_FILES = $(FHC_NETLIST)

# =============================================================================
# Corners
# =============================================================================

# Setup is signed off at the slow corner and hold at both
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Register-file macros
# =============================================================================

# The egress FIFO of the select and pack unit is built from 64x64 register
# files. The platform has no layout of them, so their GDS cells stay empty.
ifeq ($(FHC_UNIT),fhc_select_pack)
  export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
  export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
  export MACRO_PLACE_HALO  = 2 2
  export GDS_ALLOW_EMPTY   = fake.*
endif

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# =============================================================================
# Timing repair
# =============================================================================

# Every violating endpoint is repaired, not only the worst tenth
export TNS_END_PERCENT   = 100
