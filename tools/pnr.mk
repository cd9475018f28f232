# Layout and gate-level checks, outside CI:
#   make pnr (every unit in PNR_UNITS) or make pnr UNIT=<module>
#   make gatesim (both builds) or make gatesim GATESIM_BUILDS=mch_ofdm_rx
#   make gatesim GATESIM_NETLIST_DIR=build/synth reuses the netlists of make synth
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_THREADS ?= $(shell nproc)
PNR_TOPS = $(if $(UNIT),$(UNIT),$(PNR_UNITS))

GATESIM_DIR ?= $(BUILD_DIR)/gatesim
GATESIM_BUILDS ?= $(BUILDS)
GATESIM_THREADS ?= $(shell nproc)
GATESIM_MEMORY_BITS ?= 4096
# netlists of an earlier make synth (<dir>/<build>/<build>.v) in place of a new synthesis
GATESIM_NETLIST_DIR ?=

.PHONY: pnr pnr-report gatesim

# Every unit is run, and the report fails at the end if any of them failed.
pnr:
	@for unit in $(PNR_TOPS); do \
	  tools/pnr.sh $$unit $(PNR_DIR)/$$unit $(PNR_THREADS) || true; \
	done; \
	python3 tools/pnr_report.py $(PNR_DIR) $(PNR_TOPS)

pnr-report:
	@python3 tools/pnr_report.py $(PNR_DIR) $(PNR_TOPS)

gatesim:
	@status=0; \
	for top in $(GATESIM_BUILDS); do \
	  tools/gatesim.sh $$top $(GATESIM_DIR)/$$top $(GATESIM_THREADS) $(GATESIM_MEMORY_BITS) \
	    top_noiseless_$${top#mch_ofdm_} $(if $(GATESIM_NETLIST_DIR),$(GATESIM_NETLIST_DIR)/$$top/$$top.v) || status=1; \
	done; \
	exit $$status
