# Synthesis at the slow corner: make synth (both builds) or make synth UNIT=<module>
SYNTH_DIR ?= $(BUILD_DIR)/synth
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT ?= high
SYNTH_MEMORY_BITS ?= 4096
SYNTH_TOPS = $(if $(UNIT),$(UNIT),$(BUILDS))

.PHONY: synth

# Every top is run, and the target fails at the end if any of them failed.
synth:
	@status=0; \
	for top in $(SYNTH_TOPS); do \
	  echo "synth $$top"; \
	  tools/synth.sh $$top $(SYNTH_DIR)/$$top $(SYNTH_THREADS) $(SYNTH_EFFORT) $(SYNTH_MEMORY_BITS) || status=1; \
	done; \
	exit $$status
