# =============================================================================
# config.mk : layout settings of an engine unit or a whole block
# =============================================================================

# The unit is named on the make command line (PNR_UNIT=fhc_regs) and is laid
# out as its own top with the constraints of the full engine. The scheduler
# is laid out whole (PNR_UNIT=fhc_txw_top) with its own file list and
# constraints, and so is the applicator at eight antennas through its wrapper
# top (PNR_UNIT=fhc_bfw_small). The engine can also be laid out whole
# (PNR_UNIT=fhc_top), so that the paths between its units and its reset tree
# are timed after routing, and so is the RU block (PNR_UNIT=fhc_ru_top). The
# layout script passes the file list, constraints and netlist the same way.

PNR_UNIT ?= fhc_mulaw_enc
FHC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

FHC_UNITS := fhc_ingress fhc_prb_exponent fhc_bfp_bank fhc_mulaw_enc \
             fhc_modcomp fhc_inline_check fhc_select_pack fhc_regs fhc_txw_top \
             fhc_bfw_small fhc_top fhc_ru_top

ifeq ($(filter $(PNR_UNIT),$(FHC_UNITS)),)
  $(error PNR_UNIT must be one of: $(FHC_UNITS))
endif

PNR_RTL_LIST ?= $(FHC_ROOT)/rtl/fhc.f
PNR_SDC      ?= $(FHC_ROOT)/syn/fhc_top.sdc
PNR_NETLIST  ?= $(FHC_ROOT)/build/pnr/$(PNR_UNIT)/synth/$(PNR_UNIT).v

# =============================================================================
# Design
# =============================================================================

export PLATFORM          = asap7
export DESIGN_NAME       = $(PNR_UNIT)
export DESIGN_NICKNAME   = $(PNR_UNIT)

export VERILOG_FILES     = $(addprefix $(FHC_ROOT)/,$(shell cat $(PNR_RTL_LIST)))
export VERILOG_DEFINES   = -DFHC_RAM_MACROS
export SDC_FILE          = $(PNR_SDC)

# The unit is synthesized ahead of the flow from the same sources and define
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)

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

# The egress FIFO of the select and pack unit, and so of the whole engine,
# and the scheduler's class queues are built from 64x64 register files. The
# platform has no layout of them, so their GDS cells stay empty.
ifneq ($(filter $(PNR_UNIT),fhc_select_pack fhc_top fhc_txw_top),)
  export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
  export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
  export MACRO_PLACE_HALO  = 2 2
  export GDS_ALLOW_EMPTY   = fake.*
endif

# The applicator's PRB buffer is three columns of 64x64 register files and
# its beam table one 256x256 RAM at eight antennas.
ifeq ($(PNR_UNIT),fhc_bfw_small)
  export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                             $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
  export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
  export MACRO_PLACE_HALO  = 2 2
  export GDS_ALLOW_EMPTY   = fake.*
endif

# Each of the RU block's four source FIFOs is four columns of 128x64
# register files, 16 macros in all, with every pin on one long edge. The
# macros are placed by script in two columns along the die sides, backs to
# the edge, so no pin edge faces another macro. The die sides are then
# closed to ports. The placement script keeps cells 8 um back from each pin
# edge.
ifeq ($(PNR_UNIT),fhc_ru_top)
  export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
  export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
  export MACRO_PLACEMENT_TCL = $(FHC_ROOT)/syn/fhc_ru_macros.tcl
  export MACRO_PLACE_HALO    = 8 8
  export PLACE_PINS_ARGS     = -exclude left:* -exclude right:*
  export GDS_ALLOW_EMPTY     = fake.*
endif

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# The RU block's two columns of eight macros need a core about 280 um tall
ifeq ($(PNR_UNIT),fhc_ru_top)
  export CORE_ASPECT_RATIO = 2.3
endif

# =============================================================================
# Clock tree
# =============================================================================

# The reset release is timed from clock tree synthesis on
export PRE_CTS_TCL       = $(FHC_ROOT)/syn/fhc_top_cts.sdc

# =============================================================================
# Timing repair
# =============================================================================

# Every violating endpoint is repaired, not only the worst tenth
export TNS_END_PERCENT   = 100
