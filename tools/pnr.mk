# Layout and gate-level checks, outside CI:
#   make pnr (every unit in PNR_UNITS) or make pnr UNIT=<module>
#   make gatesim (both builds) or make gatesim GATESIM_BUILDS=mch_ofdm_rx
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_THREADS ?= $(shell nproc)
PNR_TOPS = $(if $(UNIT),$(UNIT),$(PNR_UNITS))

GATESIM_DIR ?= $(BUILD_DIR)/gatesim
GATESIM_BUILDS ?= $(BUILDS)
GATESIM_THREADS ?= $(shell nproc)
GATESIM_MEMORY_BITS ?= 4096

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
	    top_noiseless_$${top#mch_ofdm_} || status=1; \
	done; \
	exit $$status
