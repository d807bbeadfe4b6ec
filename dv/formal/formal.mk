# ----------------------------------------------------------------------------
# formal.mk : SymbiYosys proofs at proof size
# ----------------------------------------------------------------------------

FORMAL_DIR    := dv/formal
FORMAL_BUILD  := $(BUILD)/formal
FORMAL_JOBS   ?= 2

# Proofs in make ci, longest first, and proofs that take too long for it
FORMAL_PROOFS      := credit:counts receive:payload receive:cells credit:ring engine:small_over \
                      engine:over engine:over_after engine:small_over_second switch ring calendar
FORMAL_LONG_PROOFS := credit:grants receive:payload_frame engine:table engine:small_second \
                      engine:small engine:over_second

EQUIV_SCRIPT  := $(FORMAL_DIR)/eo_mutant_equiv.py
EQUIV_MUTANTS := M03 M04 M08 M11 M17 M30 M33

.PHONY: formal formal-long mutant-equiv

# ============================================================================
# Proof runs
# ============================================================================
# Every proof runs in the background in its own folder, at most FORMAL_JOBS
# at once, in list order. A proof that fails, errors or ends undecided
# returns non-zero, and then the target fails.

define formal_run
	@mkdir -p $(FORMAL_BUILD)
	@status=0; names=""; \
	for proof in $(1); do \
	    file=$${proof%%:*}; task=$${proof#*:}; \
	    [ "$$task" = "$$proof" ] && task=""; \
	    name=$$file$${task:+_$$task}; \
	    names="$$names $$name"; \
	    rm -f $(FORMAL_BUILD)/$$name.rc; \
	    while [ $$(jobs -rp | wc -l) -ge $(FORMAL_JOBS) ]; do sleep 1; done; \
	    ( start=$$(date +%s); \
	      TMPDIR=/tmp sby -f -d $(FORMAL_BUILD)/$$name $(FORMAL_DIR)/$$file.sby $$task \
	          > $(FORMAL_BUILD)/$$name.log 2>&1; \
	      echo $$? > $(FORMAL_BUILD)/$$name.rc; \
	      echo $$(( $$(date +%s) - start )) > $(FORMAL_BUILD)/$$name.time ) & \
	done; \
	wait; \
	for name in $$names; do \
	    if [ "$$(cat $(FORMAL_BUILD)/$$name.rc 2> /dev/null)" = 0 ]; then \
	        echo "formal $$name: PASS ($$(cat $(FORMAL_BUILD)/$$name.time) s)"; \
	    else \
	        echo "formal $$name: FAIL (see $(FORMAL_BUILD)/$$name.log)"; status=1; \
	    fi; \
	done; \
	exit $$status
endef

formal:
	$(call formal_run,$(FORMAL_PROOFS))

formal-long:
	$(call formal_run,$(FORMAL_LONG_PROOFS))

# ============================================================================
# Mutant equivalence
# ============================================================================
# Each proof leaves its verdict in build/equiv/ID/status, which the mutant
# runner reads. A proof that cannot run still leaves a FAIL verdict.

$(BUILD)/equiv/%/status: $(EQUIV_SCRIPT) dv/mutants/mutants.tsv $(wildcard rtl/*.sv) rtl/eo_top.f
	@mkdir -p $(@D)
	@TMPDIR=/tmp $(PYTHON) $(EQUIV_SCRIPT) --id $* --out $(@D) > $(@D)/script.log 2>&1 || \
	    test -s $@ || echo "FAIL $*: the proof did not run (see $(@D)/script.log)" > $@

mutant-equiv: $(EQUIV_MUTANTS:%=$(BUILD)/equiv/%/status)
	@status=0; for id in $(EQUIV_MUTANTS); do \
	    head -n 1 $(BUILD)/equiv/$$id/status; \
	    head -n 1 $(BUILD)/equiv/$$id/status | grep -q '^PASS ' || status=1; \
	done; \
	exit $$status
