FLOW_HOME ?= /opt/orfs/flow
WORK ?= $(abspath ../build/syn)
NZC_CARRIERS ?= 16
FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath config.mk) WORK_HOME=$(WORK) \
	NZC_CARRIERS=$(NZC_CARRIERS) NUM_CORES=$(shell nproc)

.PHONY: synth pnr

synth:
	$(FLOW) synth

pnr:
	$(MAKE) synth NZC_CARRIERS=2
	$(FLOW) NZC_CARRIERS=2 route
