SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
export TMPDIR := /tmp

BUILD ?= build
JOBS ?= 4
BUILDS ?= nzc nzc_no_oqpsk nzc_no_eq nzc_lean
UNIT_DIRS := $(sort $(dir $(wildcard dv/unit/*/runs)))
TOP_DIRS := $(sort $(dir $(wildcard dv/top/*/runs)))
FORMAL := $(sort $(wildcard formal/*.sby))

.PHONY: all ci lint test unit top elab formal mutants mutants-draw synth pnr header format acquisition clean

all: lint test elab

ci: lint test elab mutants

lint:
	@mkdir -p $(BUILD)/results
	@scripts/nzc_check.sh lint $(BUILDS) | tee $(BUILD)/results/lint.txt

elab:
	@mkdir -p $(BUILD)/results
	@scripts/nzc_check.sh elab $(BUILDS) | tee $(BUILD)/results/elab.txt

test:
	python3 scripts/nzc_sim.py --jobs $(JOBS) --results $(BUILD)/results/test.txt $(UNIT_DIRS) $(TOP_DIRS)

unit:
	python3 scripts/nzc_sim.py --jobs 1 --results $(BUILD)/results/unit_$(UNIT).txt dv/unit/$(UNIT)

top:
	python3 scripts/nzc_sim.py --jobs $(JOBS) --results $(BUILD)/results/top.txt $(TOP_DIRS)

formal:
	@mkdir -p $(BUILD)/results
	@scripts/nzc_check.sh formal $(FORMAL) | tee $(BUILD)/results/formal.txt

mutants:
	python3 scripts/nzc_mutants.py run --results $(BUILD)/results/mutants.txt

mutants-draw:
	python3 scripts/nzc_mutants.py draw

header:
	python3 scripts/nzc_regs_header.py

acquisition:
	@mkdir -p $(BUILD)/acquisition
	gcc -O2 -std=gnu99 -o $(BUILD)/acquisition/acq_trials dv/unit/carrier/acq_trials.c \
		dv/unit/carrier/carrier_model.c dv/unit/frame/frame_model.c dv/unit/frame/frame_stim.c -lm
	$(BUILD)/acquisition/acq_trials 100 6 0.05 4096 1
	$(BUILD)/acquisition/acq_trials 100 6 0.05 4096 101

format:
	verible-verilog-format --inplace $(wildcard rtl/*.sv rtl/*/*.sv)

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf $(BUILD)
