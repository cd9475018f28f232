# Machias-OFDM build and test entry points
BUILDS := mch_ofdm_rx mch_ofdm_sync
BUILD_DIR ?= build

# units laid out one by one, because each build is far above 40,000 cells
PNR_UNITS ?= mch_cond mch_bbuf mch_cdet mch_dcor mch_frac mch_derot mch_fft mch_reorder \
             mch_ioff mch_chest mch_track mch_eqdm mch_symout mch_ctrl

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk

.PHONY: all lint test elab formal mutants coverage targets clean

MUTANT_JOBS ?= $(shell nproc)

all: lint test elab coverage formal mutants

lint:
	@for top in $(BUILDS); do \
	  echo "lint $$top"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/$$top.f --top-module $$top || exit 1; \
	  slang --quiet -Wextra -f rtl/$$top.f --top $$top || exit 1; \
	done

test:
	@MCH_SIM=$(MCH_SIM) python3 dv/run_tests.py --build $(BUILD_DIR)/tests $(TESTS)

elab:
	@for top in $(BUILDS); do \
	  echo "elab $$top"; \
	  $(MCH_ELAB) $$top rtl/$$top.f || exit 1; \
	done

# proofs run at once
FORMAL_JOBS ?= 4

formal:
	@python3 dv/formal/run.py -j $(FORMAL_JOBS) --build $(BUILD_DIR)/formal

mutants:
	@MCH_SIM=$(MCH_SIM) python3 dv/mutants/run.py -j $(MUTANT_JOBS) --build $(BUILD_DIR)/mutants

# line, branch and cover-point coverage of the tests in dv/coverage/tests.txt, in Verilator
COVERAGE_JOBS ?= $(shell nproc)

coverage:
	@python3 dv/coverage/run.py -j $(COVERAGE_JOBS) --build $(BUILD_DIR)/coverage

# target measurements outside CI, in the chunks and seeds of the published figures; each kind has its own
# folder, so that the four-chain timing run's two parts are summed alone
TARGETS_DIR = $(BUILD_DIR)/targets
TARGETS_RUN = MCH_SIM=$(MCH_SIM) python3 dv/tb/targets.py run

targets:
	@rm -rf $(TARGETS_DIR)/timing_4ch
	@$(TARGETS_RUN) timing_4ch --bursts 600 --chunk 100 --seed 3001 --build $(TARGETS_DIR)/timing_4ch
	@$(TARGETS_RUN) timing_4ch --bursts 400 --chunk 25 --seed 3007 --build $(TARGETS_DIR)/timing_4ch
	@python3 dv/tb/targets.py sum timing_4ch --build $(TARGETS_DIR)/timing_4ch
	@$(TARGETS_RUN) timing_1ch_k5 --bursts 1000 --chunk 25 --seed 3001 --build $(TARGETS_DIR)/timing_1ch_k5
	@$(TARGETS_RUN) offset_1ch --bursts 1000 --chunk 25 --seed 3001 --build $(TARGETS_DIR)/offset_1ch
	@$(TARGETS_RUN) timing_4ch_open --bursts 1000 --chunk 25 --seed 3001 --build $(TARGETS_DIR)/timing_4ch_open
	@$(TARGETS_RUN) timing_1ch_k5_open --bursts 1000 --chunk 25 --seed 3001 --build $(TARGETS_DIR)/timing_1ch_k5_open
	@$(TARGETS_RUN) offset_1ch_open --bursts 1000 --chunk 25 --seed 3001 --build $(TARGETS_DIR)/offset_1ch_open
	@$(TARGETS_RUN) evm --bursts 1000 --chunk 20 --seed 3001 --build $(TARGETS_DIR)/evm
	@$(TARGETS_RUN) evm_long --bursts 20 --chunk 20 --seed 3001 --build $(TARGETS_DIR)/evm_long
	@$(TARGETS_RUN) back_to_back --bursts 100 --seed 5001 --build $(TARGETS_DIR)/back_to_back
	@MCH_SIM=$(MCH_SIM) python3 dv/run_tests.py -j 4 --suite dv/tb/continuous_long.suite --build $(TARGETS_DIR)/continuous

clean:
	rm -rf $(BUILD_DIR)
