# ----------------------------------------------------------------------------
# egress.mk : lint and cycle-model test of the reassembler and playout
# ----------------------------------------------------------------------------
# Run from the top of the tree: make -f dv/adapter/unit/egress/egress.mk

SHELL          := /bin/bash
BUILD          ?= build
VERILATOR      ?= verilator
SLANG          ?= slang
EGRESS_DIR     := dv/adapter/unit/egress
EGRESS_FILES   := $(shell cat $(EGRESS_DIR)/eo_fa_egress_unit.f)
EGRESS_WAIVERS := rtl/eo_lint.vlt $(EGRESS_DIR)/eo_fa_egress_unit.vlt
EGRESS_PROOF   := -GCHANNELS=4 -GBEATS=2 -GSLOTS=16 -GBUFFER_WORDS=32

.PHONY: all fa-egress-lint fa-egress-test

all: fa-egress-lint fa-egress-test

# ============================================================================
# Lint at production and proof size
# ============================================================================

fa-egress-lint:
	$(VERILATOR) --lint-only -Wall $(EGRESS_WAIVERS) $(EGRESS_FILES) --top-module eo_fa_egress_unit
	$(VERILATOR) --lint-only -Wall $(EGRESS_WAIVERS) $(EGRESS_FILES) --top-module eo_fa_egress_unit \
	    $(EGRESS_PROOF)
	$(SLANG) -q --top eo_fa_egress_unit $(EGRESS_FILES)
	$(SLANG) -q --top eo_fa_egress_unit -DSYNTHESIS $(EGRESS_FILES)
	$(SLANG) -q --top eo_fa_egress_unit $(subst -G,-G ,$(EGRESS_PROOF)) $(EGRESS_FILES)

# ============================================================================
# Cycle-model test at production and proof size
# ============================================================================
# Each run prints PASS or FAIL, and a failed assertion stops it.

$(BUILD)/fa_egress_%/Veo_fa_egress_tb: $(EGRESS_FILES) $(EGRESS_DIR)/eo_fa_egress_tb.sv
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	    --top-module eo_fa_egress_tb -Mdir $(@D) \
	    $(if $(filter proof,$*),$(EGRESS_PROOF) -GACTIVE=4) \
	    $(EGRESS_FILES) $(EGRESS_DIR)/eo_fa_egress_tb.sv > $(@D).log 2>&1 || \
	    { tail -20 $(@D).log; exit 1; }

fa-egress-test: $(BUILD)/fa_egress_full/Veo_fa_egress_tb $(BUILD)/fa_egress_proof/Veo_fa_egress_tb
	@set -o pipefail; for size in full proof; do \
	    $(BUILD)/fa_egress_$$size/Veo_fa_egress_tb | tee $(BUILD)/fa_egress_$$size.run | \
	        grep -E '^(egress|PASS|FAIL)'; \
	    grep -qx PASS $(BUILD)/fa_egress_$$size.run || exit 1; \
	done
