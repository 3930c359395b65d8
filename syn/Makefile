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
# nzc_mf, nzc_eq, nzc_carrier and nzc_frame are too large for one layout and are laid out module by
# module, the two filters and the tap update with the reduced counts of config.mk. nzc_frame_save has no
# clock.
# nzc_frame_align is last, because its clock tree synthesis stops at the resizer's hold buffer limit.
NZC_PNR_RUNS ?= sched:nzc_sched:16 ingest:nzc_ingest:16 ctx:nzc_ctx:16 regs:nzc_regs:4 dma:nzc_dma:4 \
	buf:nzc_buf:2 \
	tuner:nzc_tuner_nco:16 tuner:nzc_tuner_sincos:16 tuner:nzc_tuner_mixer:16 tuner:nzc_tuner_fir:16 \
	tuner:nzc_tuner_hb:16 tuner:nzc_tuner_gain:16 tuner:nzc_tuner_los_fir:16 tuner:nzc_tuner_los:16 \
	engine:nzc_mf_fir:16 engine:nzc_mf_agc:16 \
	engine:nzc_timing:16 \
	engine:nzc_eq_filter:16 engine:nzc_eq_update:16 engine:nzc_eq_ctx:16 \
	engine:nzc_carrier_sincos:16 engine:nzc_carrier_cordic:16 engine:nzc_carrier_freq:16 engine:nzc_carrier_dd:16 \
	engine:nzc_carrier_quad:16 engine:nzc_carrier_oqpsk:16 engine:nzc_carrier_drop:16 engine:nzc_carrier_known:16 \
	engine:nzc_carrier_rotate:16 engine:nzc_carrier_loop:16 engine:nzc_carrier_slip:16 engine:nzc_carrier_job:16 \
	engine:nzc_frame_head:16 engine:nzc_frame_corr:16 engine:nzc_frame_sync:16 engine:nzc_frame_pilot:16 \
	engine:nzc_frame_feedback:16 engine:nzc_frame_llr:16 engine:nzc_frame_scale:16 engine:nzc_frame_stamp:16 \
	engine:nzc_frame_record:16 engine:nzc_frame_estimate:16 engine:nzc_frame_tail:16 engine:nzc_frame_ctx:16 \
	engine:nzc_frame_align:16
NZC_SYNTH_UNITS ?= ingest tuner buf sched ctx regs dma engine
NZC_ENGINE_STAGES ?= nzc_mf nzc_timing nzc_eq nzc_carrier nzc_frame
# gate-level runs as unit:module, every unit whole and the engine stage by stage, and the units whose
# functional copies replace their RTL in dv/top/gate
NZC_GATE_RUNS ?= ingest:nzc_ingest tuner:nzc_tuner buf:nzc_buf sched:nzc_sched ctx:nzc_ctx regs:nzc_regs \
	dma:nzc_dma engine:nzc_mf engine:nzc_timing engine:nzc_eq engine:nzc_carrier engine:nzc_frame
NZC_GATE_COPIES ?= ingest:nzc_ingest buf:nzc_buf sched:nzc_sched ctx:nzc_ctx regs:nzc_regs dma:nzc_dma
GATE_SUMMARY ?= $(WORK)/gate/summary.txt

export TMPDIR = /tmp

NICKNAME = $(NZC_MODULE)_$(NZC_CARRIERS)c
RESULTS = $(WORK)/results/asap7/$(NICKNAME)/base
REPORTS = $(WORK)/reports/asap7/$(NICKNAME)/base

# a module of an engine stage takes the port delays of its instances in the stage's netlist
NZC_BUDGET_STAGES ?= nzc_mf nzc_eq nzc_carrier nzc_frame
NZC_STAGE = $(if $(filter engine,$(NZC_UNIT)),$(firstword $(foreach stage,$(NZC_BUDGET_STAGES),$(if $(filter $(stage)_%,$(NZC_MODULE)),$(stage)))))
BUDGET = $(if $(NZC_STAGE),$(WORK)/budget/$(NICKNAME).sdc)
STAGE_NETLIST = $(WORK)/results/asap7/$(NZC_STAGE)_$(NZC_CARRIERS)c/base/1_2_yosys.v

FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath config.mk) WORK_HOME=$(WORK) \
	NZC_UNIT=$(NZC_UNIT) NZC_MODULE=$(NZC_MODULE) NZC_CARRIERS=$(NZC_CARRIERS) NUM_CORES=$(NUM_CORES) \
	NZC_BUDGET=$(BUDGET)

.PHONY: synth units engine block pnr route budget gates gate gate-x gate-copy

synth: budget
	$(FLOW) synth
	NZC_LIB_FILES="$$($(FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	NZC_NETLIST=$(RESULTS)/1_2_yosys.v NZC_DESIGN=$(NZC_MODULE) NZC_SDC=$(abspath constraint.sdc) NZC_BUDGET=$(BUDGET) \
	sta -no_init -no_splash -exit synth_timing.tcl | grep -v 'Warning 1212' | tee $(REPORTS)/synth_timing_wc.rpt

# the full-size block, one unit at a time with the same configuration and constraints, the engine stage by
# stage
units:
	for unit in $(NZC_SYNTH_UNITS); do \
		if [ $$unit = engine ]; then $(MAKE) engine || exit 1; else $(MAKE) synth NZC_UNIT=$$unit || exit 1; fi; \
	done

# the engine's own logic with its stages as black boxes, linked with the stage netlists in the same way as
# the block, then timed at the slow corner with the constraints of a unit
ENGINE = $(WORK)/engine
ENGINE_FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath config.mk) WORK_HOME=$(ENGINE) NZC_UNIT=engine \
	NZC_MODULE=nzc_engine NZC_CARRIERS=$(NZC_CARRIERS) NUM_CORES=$(NUM_CORES)
ENGINE_RESULTS = $(ENGINE)/results/asap7/nzc_engine_$(NZC_CARRIERS)c/base
ENGINE_REPORTS = $(ENGINE)/reports/asap7/nzc_engine_$(NZC_CARRIERS)c/base
NETLIST_engine = $(ENGINE_RESULTS)/nzc_engine.v

engine:
	for stage in $(NZC_ENGINE_STAGES); do $(MAKE) synth NZC_UNIT=engine NZC_MODULE=$$stage || exit 1; done
	$(ENGINE_FLOW) NZC_BLACKBOXES="$(NZC_ENGINE_STAGES)" $(ENGINE_RESULTS)/1_2_yosys.v
	mkdir -p $(ENGINE_REPORTS)
	NZC_LIB_FILES="$$($(ENGINE_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" NZC_LINK_TOP=nzc_engine \
	NZC_UNIT_NETLISTS="$(foreach stage,$(NZC_ENGINE_STAGES),$(stage)=$(WORK)/results/asap7/$(stage)_$(NZC_CARRIERS)c/base/1_2_yosys.v)" \
	NZC_BLOCK_OPEN= NZC_GLUE=$(ENGINE_RESULTS)/1_2_yosys.v NZC_BLOCK_NETLIST=$(NETLIST_engine) \
	NZC_BLOCK_STAT=$(ENGINE_REPORTS)/engine_stat.txt yosys -q -l $(ENGINE_REPORTS)/engine_link.log -c block_link.tcl
	NZC_LIB_FILES="$$($(ENGINE_FLOW) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" NZC_DELAY=max \
	NZC_DESIGN=nzc_engine NZC_PAIRS='*' NZC_NETLIST=$(NETLIST_engine) NZC_SDC=$(abspath constraint.sdc) \
	sta -no_init -no_splash -exit block_timing.tcl | grep -v 'Warning 1212' | tee $(ENGINE_REPORTS)/engine_timing_wc.rpt

# the top's own logic with every unit as a black box, linked with the netlists of the last units run into
# one netlist of the block, which is timed for setup at the slow corner and for hold at the fast one. units
# listed in NZC_BLOCK_OPEN are left as black boxes, so the paths to and from them are not timed.
BLOCK = $(WORK)/block
BLOCK_FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath config.mk) WORK_HOME=$(BLOCK) NZC_UNIT=top \
	NZC_MODULE=nzc_top NZC_CARRIERS=$(NZC_CARRIERS) NUM_CORES=$(NUM_CORES)
BLOCK_RESULTS = $(BLOCK)/results/asap7/nzc_top_$(NZC_CARRIERS)c/base
BLOCK_REPORTS = $(BLOCK)/reports/asap7/nzc_top_$(NZC_CARRIERS)c/base
BLOCK_TIMING = NZC_DESIGN=nzc_top NZC_PAIRS='*u_engine*' NZC_NETLIST=$(BLOCK_RESULTS)/nzc_block.v NZC_SDC=$(abspath constraint.sdc) \
	sta -no_init -no_splash -exit block_timing.tcl | grep -v 'Warning 1212'

block:
	$(BLOCK_FLOW) NZC_BLACKBOXES="$(NZC_SYNTH_UNITS:%=nzc_%)" $(BLOCK_RESULTS)/1_2_yosys.v
	mkdir -p $(BLOCK_REPORTS)
	NZC_LIB_FILES="$$($(BLOCK_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	NZC_UNIT_NETLISTS="$(foreach unit,$(filter-out $(NZC_BLOCK_OPEN),$(NZC_SYNTH_UNITS)),nzc_$(unit)=$(or $(NETLIST_$(unit)),$(WORK)/results/asap7/nzc_$(unit)_$(NZC_CARRIERS)c/base/1_2_yosys.v))" \
	NZC_LINK_TOP=nzc_top NZC_BLOCK_OPEN="$(NZC_BLOCK_OPEN)" NZC_GLUE=$(BLOCK_RESULTS)/1_2_yosys.v NZC_BLOCK_NETLIST=$(BLOCK_RESULTS)/nzc_block.v \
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

route: budget
	$(FLOW) finish
	NZC_WC_LIB_FILES="$$($(FLOW) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	NZC_BC_LIB_FILES="$$($(FLOW) -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	NZC_RESULTS=$(RESULTS) openroad -no_init -no_splash -exit pnr_timing.tcl | tee $(REPORTS)/pnr_timing.rpt

# the budget of a module is written before its flow starts, which reads it with the constraints. the stage
# is synthesized first where its netlist is missing. a new budget does not restart a flow that
# has already passed synthesis, so its results must be removed for it to take a new budget.
budget:
ifneq ($(NZC_STAGE),)
	[ -f $(STAGE_NETLIST) ] || $(MAKE) synth NZC_UNIT=engine NZC_MODULE=$(NZC_STAGE)
	mkdir -p $(dir $(BUDGET))
	for corner in WC BC; do \
		delay=$$([ $$corner = WC ] && echo max || echo min); \
		NZC_LIB_FILES="$$($(FLOW) -s print-$${corner}_LIB_FILES | sed -n "s/^$${corner}_LIB_FILES: //p")" \
		NZC_NETLIST=$(STAGE_NETLIST) NZC_DESIGN=$(NZC_STAGE) NZC_SDC=$(abspath constraint.sdc) \
		NZC_BUDGET_MODULE=$(NZC_MODULE) NZC_DELAY=$$delay NZC_BUDGET_OUT=$(BUDGET).$$delay \
		sta -no_init -no_splash -exit module_budget.tcl | grep -v 'Warning 1212'; \
	done
	cat $(BUDGET).max $(BUDGET).min > $(BUDGET)
endif

# gate-level checks of a unit's or a stage's synthesized netlist: Icarus from X with the PDK's cell models,
# then a functional copy (cell functions read from the liberty files) that the Verilator top-level run in
# dv/top/gate uses in place of the RTL
GATE = $(WORK)/gate
GATE_NAME = $(patsubst nzc_%,%,$(NZC_MODULE))
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
MACRO_MODELS = $(wildcard ../rtl/macros/*.sv)
GATE_MODELS = $(addprefix ../dv/gate/nzc_gate_,pkg.sv reset.sv ctx_model.sv buf_model.sv stage_model.sv)

# parameters with which the top level or the engine instantiates each module, all at their default-build
# values. the copy takes them so that it elaborates there, and stops elaboration on any other value.
GATE_PARAMS_nzc_buf = NZC_NUM_CARRIERS
GATE_PARAMS_nzc_sched = NZC_NUM_CARRIERS
GATE_PARAMS_nzc_dma = NZC_NUM_CARRIERS
GATE_PARAMS_nzc_ctx = NZC_NUM_CARRIERS NZC_HAS_EQ
GATE_PARAMS_nzc_regs = NZC_NUM_CARRIERS NZC_HAS_EQ NZC_HAS_OQPSK
GATE_PARAMS_nzc_mf = LEAD_IDX_W
GATE_PARAMS_nzc_timing = NZC_HAS_OQPSK LEAD_IDX_W
GATE_PARAMS_nzc_eq = NZC_HAS_OQPSK
GATE_PARAMS_nzc_carrier = NZC_HAS_EQ NZC_HAS_OQPSK
GATE_VALUE_NZC_NUM_CARRIERS = $(NZC_CARRIERS)
GATE_VALUE_NZC_HAS_EQ = 1
GATE_VALUE_NZC_HAS_OQPSK = 1
GATE_VALUE_LEAD_IDX_W = 12
GATE_PARAMS = $(foreach param,$(GATE_PARAMS_$(NZC_MODULE)),$(param)=$(GATE_VALUE_$(param)))
comma := ,
space := $(subst ,, )
GATE_HEADER = $(subst |, ,$(subst $(space),$(comma)$(space),$(foreach param,$(GATE_PARAMS),parameter|int|unsigned|$(param))))
GATE_CHECK = $(foreach param,$(GATE_PARAMS),$(subst =, != ,$(param)) ||) 0
GATE_SED = -e '/^module $(NZC_MODULE)(/s/(/ \#($(GATE_HEADER)) (/' \
	-e '$$s/^endmodule/  if ($(GATE_CHECK)) begin : g_synthesized\n    $$error("parameters differ from the synthesized netlist");\n  end\nendmodule/'

# every run from X and every copy, each netlist synthesized first where it is missing; every step is
# attempted, one line a step goes to the summary, and the target fails if any step did
gates:
	mkdir -p $(GATE) $(dir $(GATE_SUMMARY))
	: > $(GATE_SUMMARY)
	status=0; \
	for run in $(addprefix x:,$(NZC_GATE_RUNS)) $(addprefix copy:,$(NZC_GATE_COPIES)); do \
		IFS=: read -r step unit module <<< "$$run"; \
		netlist=$(WORK)/results/asap7/$${module}_$(NZC_CARRIERS)c/base/1_2_yosys.v; \
		if { [ -f $$netlist ] || $(MAKE) synth NZC_UNIT=$$unit NZC_MODULE=$$module; } && \
			$(MAKE) gate-$$step NZC_UNIT=$$unit NZC_MODULE=$$module; then \
			detail=$$([ $$step = copy ] || grep -h '^PASS' $(GATE)/$${module}_x.log); \
			echo "PASS $$step $$module $$detail" | sed 's/ *$$//' >> $(GATE_SUMMARY); \
		else \
			echo "FAIL $$step $$module" >> $(GATE_SUMMARY); \
			status=1; \
		fi; \
	done; \
	cat $(GATE_SUMMARY); \
	exit $$status

gate: gate-x gate-copy

gate-x:
	mkdir -p $(GATE)
	iverilog -g2012 -s nzc_gate_$(GATE_NAME)_tb -o $(GATE)/$(NZC_MODULE)_x ../rtl/nzc_pkg.sv $(MACRO_MODELS) \
		$(CELL_MODELS) $(RESULTS)/1_2_yosys.v $(GATE_MODELS) ../dv/gate/nzc_gate_$(GATE_NAME)_tb.sv
	vvp -n $(GATE)/$(NZC_MODULE)_x | tee $(GATE)/$(NZC_MODULE)_x.log
	grep -q '^PASS' $(GATE)/$(NZC_MODULE)_x.log

gate-copy:
	mkdir -p $(GATE)
	libs="$$($(FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p' | tr ' ' '\n' | grep asap7sc7p5t)"; \
	yosys -q -p "$$(for lib in $$libs; do echo "read_liberty -ignore_miss_func $$lib;"; done) \
		read_verilog $(RESULTS)/1_2_yosys.v; hierarchy -top $(NZC_MODULE); setattr -mod -unset keep_hierarchy; flatten; opt_clean; splitnets; \
		write_verilog -noattr $(GATE)/$(NZC_MODULE)_cells.v"
	sed $(if $(GATE_PARAMS),$(GATE_SED),-e '') $(GATE)/$(NZC_MODULE)_cells.v > $(GATE)/$(NZC_MODULE)_gate.v
	# one flat module, so the top level sees no submodule of the netlist
	test "$$(grep -c '^module' $(GATE)/$(NZC_MODULE)_gate.v)" = 1
	grep -q '^module $(NZC_MODULE)\b' $(GATE)/$(NZC_MODULE)_gate.v
