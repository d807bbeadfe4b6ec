# ----------------------------------------------------------------------------
# formal.mk : SymbiYosys proofs at proof size
# ----------------------------------------------------------------------------

FORMAL_DIR    := dv/formal
FORMAL_BUILD  := $(BUILD)/formal
FORMAL_PROOFS := calendar switch receive:cells receive:payload

.PHONY: formal

# ============================================================================
# Proof runs
# ============================================================================
# Every proof runs in the background in its own folder. A proof that fails,
# errors or ends undecided returns non-zero, and then the target fails.

formal:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; pids=""; \
	for proof in $(FORMAL_PROOFS); do \
	    file=$${proof%%:*}; task=$${proof#*:}; \
	    [ "$$task" = "$$proof" ] && task=""; \
	    name=$$file$${task:+_$$task}; \
	    TMPDIR=/tmp sby -f -d $(FORMAL_BUILD)/$$name $(FORMAL_DIR)/$$file.sby $$task \
	        > $(FORMAL_BUILD)/$$name.log 2>&1 & \
	    pids="$$pids $$!:$$name"; \
	done; \
	for entry in $$pids; do \
	    pid=$${entry%%:*}; name=$${entry#*:}; \
	    if wait $$pid; then echo "formal $$name: PASS"; \
	    else echo "formal $$name: FAIL (see $(FORMAL_BUILD)/$$name.log)"; status=1; fi; \
	done; \
	exit $$status
