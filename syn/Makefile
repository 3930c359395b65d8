SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

FLOW_HOME ?= /opt/orfs/flow
NZC_UNIT ?= top
NZC_MODULE ?= nzc_$(NZC_UNIT)
NZC_CARRIERS ?= 16
NUM_CORES ?= 3
WORK ?= $(abspath ../build/syn)

# one layout per entry, as unit:module:carriers. units under 40,000 cells are laid out whole at 16
# carriers, nzc_buf, nzc_regs and nzc_dma with fewer carriers, and nzc_tuner and nzc_engine stage by stage.
# nzc_mf, nzc_eq and nzc_frame have no size parameter and are too large for one layout, so they are left out.
NZC_PNR_RUNS ?= sched:nzc_sched:16 ingest:nzc_ingest:16 ctx:nzc_ctx:16 regs:nzc_regs:4 dma:nzc_dma:4 \
	buf:nzc_buf:2 \
	tuner:nzc_tuner_nco:16 tuner:nzc_tuner_sincos:16 tuner:nzc_tuner_mixer:16 tuner:nzc_tuner_fir:16 \
	tuner:nzc_tuner_hb:16 tuner:nzc_tuner_gain:16 tuner:nzc_tuner_los_fir:16 tuner:nzc_tuner_los:16 \
	engine:nzc_timing:16 engine:nzc_carrier:16
NZC_SYNTH_UNITS ?= ingest tuner buf sched ctx regs dma engine

export TMPDIR = /tmp

FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath config.mk) WORK_HOME=$(WORK) \
	NZC_UNIT=$(NZC_UNIT) NZC_MODULE=$(NZC_MODULE) NZC_CARRIERS=$(NZC_CARRIERS) NUM_CORES=$(NUM_CORES)
NICKNAME = $(NZC_MODULE)_$(NZC_CARRIERS)c
RESULTS = $(WORK)/results/asap7/$(NICKNAME)/base
REPORTS = $(WORK)/reports/asap7/$(NICKNAME)/base

.PHONY: synth units block pnr route gate

synth:
	$(FLOW) synth
	NZC_LIB_FILES="$$($(FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	NZC_NETLIST=$(RESULTS)/1_2_yosys.v NZC_DESIGN=$(NZC_MODULE) NZC_SDC=$(abspath constraint.sdc) \
	sta -no_init -no_splash -exit synth_timing.tcl | grep -v 'Warning 1212' | tee $(REPORTS)/synth_timing_wc.rpt

# the full-size block, one unit at a time with the same configuration and constraints
units:
	for unit in $(NZC_SYNTH_UNITS); do $(MAKE) synth NZC_UNIT=$$unit || exit 1; done

# the top's own logic with every unit as a black box, linked with the netlists of the last units run into
# one netlist of the block, which is timed for setup at the slow corner and for hold at the fast one. units
# listed in NZC_BLOCK_OPEN are left as black boxes, so the paths to and from them are not timed.
BLOCK = $(WORK)/block
BLOCK_FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath config.mk) WORK_HOME=$(BLOCK) NZC_UNIT=top \
	NZC_MODULE=nzc_top NZC_CARRIERS=$(NZC_CARRIERS) NUM_CORES=$(NUM_CORES)
BLOCK_RESULTS = $(BLOCK)/results/asap7/nzc_top_$(NZC_CARRIERS)c/base
BLOCK_REPORTS = $(BLOCK)/reports/asap7/nzc_top_$(NZC_CARRIERS)c/base
BLOCK_TIMING = NZC_NETLIST=$(BLOCK_RESULTS)/nzc_block.v NZC_SDC=$(abspath constraint.sdc) \
	sta -no_init -no_splash -exit block_timing.tcl | grep -v 'Warning 1212'

block:
	$(BLOCK_FLOW) NZC_BLACKBOXES="$(NZC_SYNTH_UNITS:%=nzc_%)" $(BLOCK_RESULTS)/1_2_yosys.v
	mkdir -p $(BLOCK_REPORTS)
	NZC_LIB_FILES="$$($(BLOCK_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	NZC_UNIT_NETLISTS="$(foreach unit,$(filter-out $(NZC_BLOCK_OPEN),$(NZC_SYNTH_UNITS)),nzc_$(unit)=$(WORK)/results/asap7/nzc_$(unit)_$(NZC_CARRIERS)c/base/1_2_yosys.v)" \
	NZC_BLOCK_OPEN="$(NZC_BLOCK_OPEN)" NZC_GLUE=$(BLOCK_RESULTS)/1_2_yosys.v NZC_BLOCK_NETLIST=$(BLOCK_RESULTS)/nzc_block.v \
	NZC_BLOCK_STAT=$(BLOCK_REPORTS)/block_stat.txt yosys -q -l $(BLOCK_REPORTS)/block_link.log -c block_link.tcl
	NZC_LIB_FILES="$$($(BLOCK_FLOW) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" NZC_DELAY=max \
	$(BLOCK_TIMING) | tee $(BLOCK_REPORTS)/block_timing_wc.rpt
	NZC_LIB_FILES="$$($(BLOCK_FLOW) -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" NZC_DELAY=min \
	$(BLOCK_TIMING) | tee $(BLOCK_REPORTS)/block_timing_bc.rpt

pnr:
	for run in $(NZC_PNR_RUNS); do \
		IFS=: read -r unit module carriers <<< "$$run"; \
		$(MAKE) route NZC_UNIT=$$unit NZC_MODULE=$$module NZC_CARRIERS=$$carriers || exit 1; \
	done
	python3 ../scripts/nzc_pnr_report.py --work $(WORK) $(NZC_PNR_RUNS)

route:
	$(FLOW) finish
	NZC_WC_LIB_FILES="$$($(FLOW) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	NZC_BC_LIB_FILES="$$($(FLOW) -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	NZC_RESULTS=$(RESULTS) openroad -no_init -no_splash -exit pnr_timing.tcl | tee $(REPORTS)/pnr_timing.rpt

# gate-level checks of a unit's synthesized netlist: Icarus from X with the PDK's cell models, then a
# functional copy (cell functions read from the liberty files) that the Verilator top-level run in
# dv/top/gate uses in place of the unit's RTL
GATE = $(WORK)/gate
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)

gate:
	mkdir -p $(GATE)
	iverilog -g2012 -o $(GATE)/nzc_$(NZC_UNIT)_x ../rtl/nzc_pkg.sv $(CELL_MODELS) $(RESULTS)/1_2_yosys.v \
		../dv/gate/nzc_gate_$(NZC_UNIT)_tb.sv
	vvp -n $(GATE)/nzc_$(NZC_UNIT)_x | tee $(GATE)/nzc_$(NZC_UNIT)_x.log
	grep -q '^PASS' $(GATE)/nzc_$(NZC_UNIT)_x.log
	libs="$$($(FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p' | tr ' ' '\n' | grep asap7sc7p5t)"; \
	yosys -q -p "$$(for lib in $$libs; do echo "read_liberty -ignore_miss_func $$lib;"; done) \
		read_verilog $(RESULTS)/1_2_yosys.v; hierarchy -top nzc_$(NZC_UNIT); flatten; opt_clean; \
		write_verilog -noattr $(GATE)/nzc_$(NZC_UNIT)_cells.v"
	# the top level sets the carrier count, which must be the synthesized one
	sed 's/^module nzc_$(NZC_UNIT)(/module nzc_$(NZC_UNIT) #(parameter int unsigned NZC_NUM_CARRIERS = $(NZC_CARRIERS)) (/' \
		$(GATE)/nzc_$(NZC_UNIT)_cells.v > $(GATE)/nzc_$(NZC_UNIT)_gate.v
	grep -q '^module nzc_$(NZC_UNIT) #' $(GATE)/nzc_$(NZC_UNIT)_gate.v
