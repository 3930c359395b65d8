SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

FLOW_HOME ?= /opt/orfs/flow
NZC_UNIT ?= top
NZC_CARRIERS ?= 16
NUM_CORES ?= 3
WORK ?= $(abspath ../build/syn)
NZC_PNR_UNITS ?= ingest sched
NZC_SYNTH_UNITS ?= ingest tuner buf sched ctx regs dma engine

export TMPDIR = /tmp

FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath config.mk) WORK_HOME=$(WORK) \
	NZC_UNIT=$(NZC_UNIT) NZC_CARRIERS=$(NZC_CARRIERS) NUM_CORES=$(NUM_CORES)
NICKNAME = nzc_$(NZC_UNIT)_$(NZC_CARRIERS)c
RESULTS = $(WORK)/results/asap7/$(NICKNAME)/base
REPORTS = $(WORK)/reports/asap7/$(NICKNAME)/base

.PHONY: synth units pnr route

synth:
	$(FLOW) synth
	NZC_LIB_FILES="$$($(FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	NZC_NETLIST=$(RESULTS)/1_2_yosys.v NZC_DESIGN=nzc_$(NZC_UNIT) NZC_SDC=$(abspath constraint.sdc) \
	sta -no_init -no_splash -exit synth_timing.tcl | grep -v 'Warning 1212' | tee $(REPORTS)/synth_timing_wc.rpt

# the full-size block, one unit at a time with the same configuration and constraints
units:
	for unit in $(NZC_SYNTH_UNITS); do $(MAKE) synth NZC_UNIT=$$unit || exit 1; done

pnr:
	for unit in $(NZC_PNR_UNITS); do $(MAKE) route NZC_UNIT=$$unit || exit 1; done

route:
	$(FLOW) finish
	NZC_WC_LIB_FILES="$$($(FLOW) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	NZC_BC_LIB_FILES="$$($(FLOW) -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	NZC_RESULTS=$(RESULTS) openroad -no_init -no_splash -exit pnr_timing.tcl | tee $(REPORTS)/pnr_timing.rpt
