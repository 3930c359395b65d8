export DESIGN_NAME = nzc_top
export DESIGN_NICKNAME = nzc_top_$(NZC_CARRIERS)c
export PLATFORM = asap7

NZC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
NZC_CARRIERS ?= 16

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export VERILOG_FILES = $(addprefix $(NZC_ROOT)/,$(shell grep -v '^-' $(NZC_ROOT)/rtl/nzc_rtl.f))
export VERILOG_TOP_PARAMS = NZC_NUM_CARRIERS $(NZC_CARRIERS) NZC_HAS_EQ 0
export SDC_FILE = $(NZC_ROOT)/syn/constraint.sdc

NZC_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram_256x128 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(NZC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(NZC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE =
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
