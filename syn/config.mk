# ============================================================================
# config.mk
# OpenROAD flow configuration for ASAP7
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

KD_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM        = asap7
export DESIGN_NAME    ?= kd_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Sources come from the file lists, nested lists included
SYN_FILE_LISTS  ?= rtl/kd_prim.f rtl/kd_ram_asap7.f rtl/kd_units.f
SYN_EXTRA_FILES ?=
SYN_SOURCES     := $(shell cd $(KD_ROOT) && scripts/syn_sources.sh $(SYN_FILE_LISTS))

export VERILOG_FILES        = $(addprefix $(KD_ROOT)/,$(SYN_SOURCES)) $(SYN_EXTRA_FILES)
export VERILOG_INCLUDE_DIRS = $(KD_ROOT)/rtl
export VERILOG_DEFINES     ?=
export SDC_FILE             = $(KD_ROOT)/syn/constraints.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# ----------------------------------------------------------------------------
# Macros and corners
# ----------------------------------------------------------------------------

KD_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
            fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39 fakeram_512x8 \
            fakeram_32x46 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(KD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macro libraries exist at one corner only, so both corners share them.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------

export CORE_UTILIZATION  ?= 40
export PLACE_DENSITY     ?= 0.55
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*
