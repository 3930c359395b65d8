NZC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
NZC_CARRIERS ?= 16
NZC_UNIT ?= top
NZC_MODULE ?= nzc_$(NZC_UNIT)

# file lists, with nested -f lists expanded and -G lines dropped
nzc_expand = $(foreach line,$(shell sed -e 's/^-f  */-f:/' -e '/^-G/d' -e '/^\/\//d' $(1)), \
  $(if $(filter -f:%,$(line)),$(call nzc_expand,$(NZC_ROOT)/$(patsubst -f:%,%,$(line))),$(NZC_ROOT)/$(line)))

NZC_RTL_FILES := $(call nzc_expand,$(NZC_ROOT)/rtl/nzc_rtl.f)
NZC_COMMON_FILES := $(filter $(NZC_ROOT)/rtl/nzc_pkg.sv $(NZC_ROOT)/rtl/nzc_ctx_word_pkg.sv $(NZC_ROOT)/rtl/common/%,$(NZC_RTL_FILES))

NZC_UNIT_FILES_top = $(NZC_RTL_FILES)
NZC_UNIT_FILES_ingest = $(NZC_COMMON_FILES) $(filter $(NZC_ROOT)/rtl/ingest/%,$(NZC_RTL_FILES))
ifeq ($(NZC_UNIT_FILES_$(NZC_UNIT)),)
NZC_UNIT_FILES_$(NZC_UNIT) := $(NZC_COMMON_FILES) $(call nzc_expand,$(NZC_ROOT)/rtl/$(NZC_UNIT)/nzc_$(NZC_UNIT).f)
endif

# top-level parameters of each unit, in the default build
NZC_PARAMS_top = NZC_NUM_CARRIERS $(NZC_CARRIERS) NZC_HAS_EQ 1
NZC_PARAMS_ctx = NZC_NUM_CARRIERS $(NZC_CARRIERS) NZC_HAS_EQ 1
NZC_PARAMS_regs = NZC_NUM_CARRIERS $(NZC_CARRIERS) NZC_HAS_EQ 1
NZC_PARAMS_engine = NZC_HAS_EQ 1
NZC_PARAMS_buf = NZC_NUM_CARRIERS $(NZC_CARRIERS)
NZC_PARAMS_sched = NZC_NUM_CARRIERS $(NZC_CARRIERS)
NZC_PARAMS_dma = NZC_NUM_CARRIERS $(NZC_CARRIERS)

# a stage of the engine takes the values with which nzc_engine instantiates it in the default build
NZC_PARAMS_nzc_mf = LEAD_IDX_W 12
NZC_PARAMS_nzc_timing = NZC_HAS_OQPSK 1 LEAD_IDX_W 12
NZC_PARAMS_nzc_eq = NZC_HAS_OQPSK 1
NZC_PARAMS_nzc_carrier = NZC_HAS_EQ 1 NZC_HAS_OQPSK 1

# modules of a stage laid out on their own take the values of their instance in the default build
NZC_PARAMS_nzc_eq_ctx = NZC_HAS_OQPSK 1 CFG_WORDS 3 STATE_WORDS 13 CLOSE_DELAY 17
NZC_PARAMS_nzc_carrier_rotate = DELAY 6
NZC_PARAMS_nzc_carrier_loop = CORDIC_STAGES 12 NZC_HAS_OQPSK 1
NZC_PARAMS_nzc_carrier_job = NZC_HAS_OQPSK 1

# the 2,154 ports of nzc_eq_ctx need more pin positions than the edge of a die at 40% utilization holds
ifeq ($(NZC_MODULE),nzc_eq_ctx)
export override CORE_UTILIZATION = 25
endif

# reduced tap and coefficient counts, for layout only. the product keeps the full sizes, which exceed the
# memory of this machine in one layout. the matched filter has 2 coefficients, because its layout with 3
# (28,156 cells) took more than an hour.
NZC_PARAMS_nzc_mf_fir = TAG_W 12 COEFS 2
NZC_PARAMS_nzc_eq_filter = LINE 34 TAPS 2
NZC_PARAMS_nzc_eq_update = TAPS 5

# a stage of a unit (NZC_MODULE) is built from the unit's files, with the values of NZC_PARAMS_<module>
# where they are listed and its own defaults otherwise
export DESIGN_NAME = $(NZC_MODULE)
export DESIGN_NICKNAME = $(NZC_MODULE)_$(NZC_CARRIERS)c
export PLATFORM = asap7

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export VERILOG_FILES = $(strip $(NZC_UNIT_FILES_$(NZC_UNIT)))
export VERILOG_TOP_PARAMS = $(if $(filter nzc_$(NZC_UNIT),$(NZC_MODULE)),$(NZC_PARAMS_$(NZC_UNIT)),$(NZC_PARAMS_$(NZC_MODULE)))
export SDC_FILE = $(NZC_ROOT)/syn/constraint.sdc
export NZC_BUDGET ?=

# the reset synchronizer keeps its instance at the top, because the constraints find the top level by it.
# a stage keeps every module that is laid out alone, so that its ports can be timed in the stage for their
# budgets. those listed here are below the flow's minimum keep size. the linked block synthesizes the top
# with its units as black boxes (NZC_BLACKBOXES).
NZC_KEEP_nzc_top = nzc_rst_sync$$nzc_top.u_rst_sync
NZC_KEEP_nzc_frame = nzc_frame_align$$nzc_frame.u_align nzc_frame_feedback$$nzc_frame.u_feedback \
	nzc_frame_tail$$nzc_frame.u_tail
NZC_KEEP_nzc_carrier = nzc_carrier_drop$$nzc_carrier.u_drop nzc_carrier_known$$nzc_carrier.u_known \
	nzc_carrier_job$$nzc_carrier.u_job
export SYNTH_KEEP_MODULES = $(NZC_KEEP_$(NZC_MODULE))
export SYNTH_BLACKBOXES = $(NZC_BLACKBOXES)
ifneq ($(NZC_BLACKBOXES),)
export SYNTH_MINIMUM_KEEP_SIZE =
endif

# every macro the RAM wrappers can choose
NZC_MACROS = $(basename $(notdir $(wildcard $(NZC_ROOT)/rtl/macros/*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(NZC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(NZC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# the engine's sine table (512 x 15 bits) is a constant case table that yosys infers as a ROM and maps to
# logic. the limit is raised just above it, so an array of flops that should be a macro is still refused.
export SYNTH_MEMORY_MAX_BITS = 8192

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE =
# hold is repaired before detailed routing on estimated wires, and the extracted fast corner came out 1.2 ps
# short on nzc_sched with 5 ps, so 10 ps is kept. a larger margin runs into the resizer's limit of one hold
# buffer for every five cells (RSZ-0060), because with the 50 ps hold uncertainty most paths between
# registers lie within 20 ps of their limit. on the clock tree of nzc_sched, hold repair inserts 520 buffers
# with no margin, 1,867 with 5 ps, 2,669 with 10 ps and stops at the limit with 20 ps.
NZC_HOLD_MARGIN = 10

# nzc_ingest came out 0.6 ps short at the fast corner with 10 ps, on the bypass from the sample delay line
# into the beat register (one AO21). the routed clock tree reverses a skew of 3.6 ps between those two
# registers into one of 5.2 ps, so 15 ps is used there. it has 1,427 hold buffers at 10 ps, well below the
# limit.
NZC_HOLD_MARGIN_nzc_ingest = 15

# nzc_carrier_known and nzc_frame_head register most of their inputs directly, and the earliest arrival
# of those inputs in the stage lies within the hold uncertainty. with 10 ps, clock tree synthesis stopped
# at the resizer's limit after 126 hold buffers in the 368 cells of nzc_carrier_known, and after 883 in
# the 2,726 of nzc_frame_head, where 658 endpoints missed by at most 9.3 ps.
NZC_HOLD_MARGIN_nzc_carrier_known = 5
NZC_HOLD_MARGIN_nzc_frame_head = 5
export HOLD_SLACK_MARGIN = $(or $(NZC_HOLD_MARGIN_$(NZC_MODULE)),$(NZC_HOLD_MARGIN))

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
