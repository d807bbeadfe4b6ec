# ----------------------------------------------------------------------------
# formal.mk : fabric adapter proofs at proof size
# ----------------------------------------------------------------------------

SHELL           := /bin/bash
BUILD           ?= build
FA_FORMAL_DIR   := dv/adapter/formal
FA_FORMAL_BUILD := $(BUILD)/fa_formal
FA_FORMAL_JOBS  ?= 2

# Proofs as name:file:task, longest first
FA_FORMAL_PROOFS := egress_near:egress:near egress_reach:egress:cover egress:egress:prove \
                    buffer:ingress:buffer csr:csr: maps:maps:prove segmenter:ingress:segmenter \
                    maps_reach:maps:cover buffer_reach:ingress:buffer_cover \
                    segmenter_reach:ingress:segmenter_cover

.PHONY: fa-formal

# ============================================================================
# Proof runs
# ============================================================================
# Every proof runs in its own folder, at most FA_FORMAL_JOBS at once. A proof
# that fails, errors, ends undecided or cannot start counts as failed.

fa-formal:
	@mkdir -p $(FA_FORMAL_BUILD)
	@names=""; \
	for proof in $(FA_FORMAL_PROOFS); do \
	    name=$${proof%%:*}; rest=$${proof#*:}; file=$${rest%%:*}; task=$${rest#*:}; \
	    names="$$names $$name"; \
	    rm -f $(FA_FORMAL_BUILD)/$$name.rc $(FA_FORMAL_BUILD)/$$name.time; \
	    while [ $$(jobs -rp | wc -l) -ge $(FA_FORMAL_JOBS) ]; do sleep 1; done; \
	    ( start=$$(date +%s); \
	      TMPDIR=/tmp sby -f -d $(FA_FORMAL_BUILD)/$$name $(FA_FORMAL_DIR)/$$file.sby $${task:+$$task} \
	          > $(FA_FORMAL_BUILD)/$$name.log 2>&1; \
	      echo $$? > $(FA_FORMAL_BUILD)/$$name.rc; \
	      echo $$(( $$(date +%s) - start )) > $(FA_FORMAL_BUILD)/$$name.time ) & \
	done; \
	wait; \
	passed=0; failed=0; \
	for name in $$names; do \
	    if [ "$$(cat $(FA_FORMAL_BUILD)/$$name.rc 2> /dev/null)" = 0 ]; then \
	        echo "PASS $$name ($$(cat $(FA_FORMAL_BUILD)/$$name.time) s)"; passed=$$((passed + 1)); \
	    else \
	        echo "FAIL $$name (log in $(FA_FORMAL_BUILD)/$$name.log)"; failed=$$((failed + 1)); \
	    fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
