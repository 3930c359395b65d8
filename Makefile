SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
export TMPDIR := /tmp

BUILD ?= build
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
BUILDS ?= nzc nzc_no_oqpsk nzc_no_eq nzc_lean
UNIT_DIRS := $(sort $(dir $(wildcard dv/unit/*/runs)))
LONG_DIRS := dv/top/load_long/
GATE_DIRS := dv/top/gate/
TOP_DIRS := $(filter-out $(LONG_DIRS) $(GATE_DIRS),$(sort $(dir $(wildcard dv/top/*/runs))))
LONG_RUN_DIRS := $(filter-out $(LONG_DIRS) $(GATE_DIRS),$(sort $(dir $(wildcard dv/unit/*/runs_long dv/top/*/runs_long))))
VLT_INCLUDE := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
ACQ_MODEL := $(addprefix dv/model/nzc_model_,ingest.c tuner.c buf.c mf.c timing.c eq.c carrier.c frame.c engine.c)
FORMAL := $(sort $(wildcard formal/*.sby))
UNIT_JOBS ?= 2
COVERAGE ?= 0
FORMAL_TIMEOUT ?= 1800

.PHONY: all ci lint test test-long unit top elab coverage formal mutants mutants-formal mutants-draw synth pnr \
	header format acquisition chain-sweep load-long gate clean

all: lint test elab

ci: lint test elab mutants

lint:
	@mkdir -p $(BUILD)/results
	@JOBS=$(JOBS) scripts/nzc_check.sh lint $(BUILDS) | tee $(BUILD)/results/lint.txt

elab:
	@mkdir -p $(BUILD)/results
	@JOBS=$(JOBS) scripts/nzc_check.sh elab $(BUILDS) | tee $(BUILD)/results/elab.txt

# make test COVERAGE=1 builds with coverage, so make coverage only merges what the runs wrote; the
# top-level testbenches count cover points only, because line coverage slows their runs by a sixth
test:
	python3 scripts/nzc_sim.py --jobs $(JOBS) --build $(BUILD)/sim $(if $(filter 1,$(COVERAGE)),--coverage) \
		--cover-points-only dv/top \
		--timing $(BUILD)/results/test_timing.tsv --results $(BUILD)/results/test.txt $(UNIT_DIRS) $(TOP_DIRS)

# the long runs include the 2^24-cycle occupancy window of dv/top/equalizer, which takes one to two hours
test-long:
	python3 scripts/nzc_sim.py --jobs $(JOBS) --timeout 30000 --build $(BUILD)/sim $(if $(filter 1,$(COVERAGE)),--coverage) \
		--cover-points-only dv/top \
		--runs-file runs_long --timing $(BUILD)/results/test_long_timing.tsv \
		--results $(BUILD)/results/test_long.txt $(LONG_RUN_DIRS)

unit:
	python3 scripts/nzc_sim.py --jobs $(UNIT_JOBS) --build $(BUILD)/sim --results $(BUILD)/results/unit_$(UNIT).txt \
		dv/unit/$(UNIT)

top:
	python3 scripts/nzc_sim.py --jobs $(JOBS) --build $(BUILD)/sim --results $(BUILD)/results/top.txt $(TOP_DIRS)

coverage:
	python3 scripts/nzc_coverage.py --data $(BUILD)/sim --out $(BUILD)/coverage --results $(BUILD)/results/coverage.txt

formal:
	python3 scripts/nzc_formal.py --jobs $(JOBS) --timeout $(FORMAL_TIMEOUT) --out $(BUILD)/formal \
		--results $(BUILD)/results/formal.txt $(FORMAL)

mutants:
	python3 scripts/nzc_mutants.py run --jobs $(JOBS) --results $(BUILD)/results/mutants.txt

mutants-formal:
	python3 scripts/nzc_mutants.py prove --jobs $(JOBS) --results $(BUILD)/results/mutants_formal.txt

mutants-draw:
	python3 scripts/nzc_mutants.py draw

header:
	python3 scripts/nzc_regs_header.py

# the carrier of top_acquire_low is 9.3 dB weaker than that of top_acquire, and both cases run even when
# the first misses
ACQ_CASES := top_acquire:acq top_acquire_low:acq_low

acquisition:
	@mkdir -p $(BUILD)/acquisition
	for item in $(ACQ_CASES); do \
		python3 dv/gen/nzc_gen.py dv/tests/cases/$${item%%:*}.json --seed 1 --trials 100 --binary \
			--out $(BUILD)/acquisition --run $${item##*:} > $(BUILD)/acquisition/generate_$${item##*:}.log; \
	done
	gcc -O2 -std=gnu99 -I$(VLT_INCLUDE) -o $(BUILD)/acquisition/nzc_acq dv/top/load/nzc_acq.c \
		dv/tb/nzc_tb_cfg.c $(ACQ_MODEL) -lm
	# the carrier starts at stream beat 1908, where the top-level testbench of the default build issues START,
	# and, as in that testbench, stream beat 0 arrives before the first ready cycle and is lost
	status=0; \
	for item in $(ACQ_CASES); do \
		echo "acquisition: $${item%%:*}"; \
		$(BUILD)/acquisition/nzc_acq $(BUILD)/acquisition $${item##*:} 1 100 4096 95 1908 1 || status=1; \
	done; \
	exit $$status

# the C model of the chain over seeds and start beats, with the frequency hold and without it (-DNZC_HOLD_JOBS=0)
# usage: scripts/nzc_chain_sweep.py CASE.json:FIRST-LAST ... [--checks steps|fade] [--beats FIRST:LAST:STEP]
#        [--hold-jobs N] [--out DIR] [--jobs N]
CHAIN_CASES := dv/tests/cases
CHAIN_QUARTER := $(CHAIN_CASES)/top_oqpsk_quarter_back.json:61-71 $(CHAIN_CASES)/top_oqpsk_quarter_twice.json:61-63
CHAIN_FADES := $(foreach case,oqpsk_fade oqpsk_fade_long qpsk_fade qpsk_fade_long 8psk_fade 8psk_fade_long \
	8psk_fade_block 8psk_fade_block_long,$(CHAIN_CASES)/top_$(case).json:28-35)
CHAIN_STEPS := $(foreach case,qpsk 8psk oqpsk,$(CHAIN_CASES)/top_$(case)_freq_step.json:1-4)

chain-sweep:
	@mkdir -p $(BUILD)/results
	for hold in "" "--hold-jobs 0"; do \
		python3 scripts/nzc_chain_sweep.py $(CHAIN_QUARTER) --out $(BUILD)/chain_sweep $$hold; \
		python3 scripts/nzc_chain_sweep.py $(CHAIN_FADES) --checks fade --beats 1900:2020:20 \
			--out $(BUILD)/chain_sweep $$hold; \
		python3 scripts/nzc_chain_sweep.py $(CHAIN_STEPS) --beats 1900:2020:20 --out $(BUILD)/chain_sweep $$hold; \
	done | tee $(BUILD)/results/chain_sweep.txt

load-long:
	python3 scripts/nzc_sim.py --jobs 1 --timeout 30000 --results $(BUILD)/results/load_long.txt $(LONG_DIRS)

# every unit's netlist, and the engine's stage by stage, from X in Icarus (each synthesized first where its
# netlist is missing), then the top-level run with the units of NZC_GATE_COPIES as functional copies.
# both parts always run, and the target fails if either did
gate:
	@mkdir -p $(BUILD)/results
	status=0; \
	$(MAKE) -C syn gates GATE_SUMMARY=$(abspath $(BUILD)/results/gate_x.txt) || status=1; \
	python3 scripts/nzc_sim.py --jobs 1 --make-jobs 2 --timeout 14400 --build $(BUILD)/sim \
		--results $(BUILD)/results/gate.txt $(GATE_DIRS) || status=1; \
	exit $$status

format:
	verible-verilog-format --inplace $(wildcard rtl/*.sv rtl/*/*.sv)

synth:
	$(MAKE) -C syn units block

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf $(BUILD)
