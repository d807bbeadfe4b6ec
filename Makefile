# ----------------------------------------------------------------------------
# Makefile : lint, test, elaboration, formal, mutants and synthesis
# ----------------------------------------------------------------------------

SHELL        := /bin/bash
export TMPDIR := /tmp

BUILD        ?= build
RTL_FILES    := $(shell cat rtl/eo_top.f)
PROOF_PARAMS := -GPORTS=4 -GBEATS=2 -GSLOTS=16 -GCONTROL=8
VERILATOR    ?= verilator
YOSYS        ?= yosys
SLANG        ?= slang
PYTHON       ?= python3

# Verilator builds share one compiler cache, so a mutant rebuilds only the
# module it changes
export OBJCACHE   ?= $(shell command -v ccache > /dev/null && echo ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

.PHONY: all ci lint test model-test elab formal mutants spacing synth clean

all: lint test elab

# ============================================================================
# Lint
# ============================================================================
# Verilator -Wall and slang, at production and proof size. Waivers are in
# rtl/eo_lint.vlt, each with its reason.

lint:
	$(VERILATOR) --lint-only -Wall rtl/eo_lint.vlt -f rtl/eo_top.f --top-module eo_top
	$(VERILATOR) --lint-only -Wall rtl/eo_lint.vlt -f rtl/eo_top.f --top-module eo_top $(PROOF_PARAMS)
	$(SLANG) -q --top eo_top $(RTL_FILES)
	$(SLANG) -q --top eo_top -DSYNTHESIS $(RTL_FILES)
	$(SLANG) -q --top eo_top $(subst -G,-G ,$(PROOF_PARAMS)) $(RTL_FILES)

# ============================================================================
# Elaboration
# ============================================================================
# Yosys reads the synthesis view and must find no latch, no combinational
# loop and no undriven or multiply driven net.

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# ============================================================================
# Tests
# ============================================================================

include dv/tests.mk
include dv/tb/engine/engine.mk
include dv/tb/sched/sched.mk
include dv/formal/formal.mk

test: model-test engine-test tb-test

SPACING_JOBS ?= 4

# Targets 3 and 2 over the 200 random full demands, summary lines only
model-test:
	$(PYTHON) dv/model/eo_schedule_model.py --selftest
	$(PYTHON) dv/model/eo_ref_model.py --selftest
	mkdir -p $(BUILD)
	$(PYTHON) dv/model/eo_spacing_run.py --jobs $(SPACING_JOBS) > $(BUILD)/spacing.log; \
	  status=$$?; tail -n 5 $(BUILD)/spacing.log; exit $$status

# The same run with every miss listed
spacing:
	mkdir -p $(BUILD)
	$(PYTHON) dv/model/eo_spacing_run.py --jobs $(SPACING_JOBS) > $(BUILD)/spacing.log; \
	  status=$$?; cat $(BUILD)/spacing.log; exit $$status

clean:
	rm -rf $(BUILD)

# ============================================================================
# Mutants
# ============================================================================
# Deliberate one-line faults from dv/mutants/mutants.tsv, each applied to a
# copy of the sources and run against the test that catches it.

MUTANT_JOBS ?= 4

mutants: build/cases/full/.generated build/cases/proof/.generated
	$(PYTHON) dv/mutants/eo_run_mutants.py --jobs $(MUTANT_JOBS)

# ============================================================================
# Continuous integration
# ============================================================================
# Every step is run, and each test case, testbench run and mutant counts once.
# The top-level cases run before the mutants, whose kills count only against
# cases that pass.
# Cases in KNOWN_FAILURES are listed in the README known issues and are
# reported without failing the run.

KNOWN_FAILURES := full/credit_pool

ci:
	@mkdir -p $(BUILD)/ci; passed=0; failed=0; \
	for step in lint elab; do \
	    if $(MAKE) --no-print-directory $$step > $(BUILD)/ci/$$step.log 2>&1; then \
	        echo "PASS $$step"; passed=$$((passed + 1)); \
	    else echo "FAIL $$step (log in $(BUILD)/ci/$$step.log)"; failed=$$((failed + 1)); fi; \
	done; \
	$(MAKE) --no-print-directory -k tb-test > $(BUILD)/ci/tb-test.log 2>&1; \
	for step in model-test engine-test mutants; do \
	    $(MAKE) --no-print-directory $$step > $(BUILD)/ci/$$step.log 2>&1; status=$$?; \
	    counts=$$(grep -Eo '[0-9]+ passed, [0-9]+ failed' $(BUILD)/ci/$$step.log | \
	        awk '{ p += $$1; f += $$3 } END { print p + 0, f + 0, NR }'); \
	    set -- $$counts; \
	    if [ "$$3" -eq 0 ] || { [ $$status -ne 0 ] && [ "$$2" -eq 0 ]; }; then \
	        echo "FAIL $$step: no result (log in $(BUILD)/ci/$$step.log)"; failed=$$((failed + 1)); \
	    else echo "$$step: $$1 passed, $$2 failed"; \
	        passed=$$((passed + $$1)); failed=$$((failed + $$2)); fi; \
	done; \
	for name in $(CASES_FULL:%=full/%) $(CASES_PROOF:%=proof/%); do \
	    log=build/results/$$name.log; \
	    if [ -f $$log ] && tail -n 1 $$log | grep -q '^PASS '; then passed=$$((passed + 1)); \
	    elif echo " $(KNOWN_FAILURES) " | grep -q " $$name "; then \
	        echo "known issue $$name: $$(tail -n 1 $$log 2>/dev/null)"; \
	    else echo "FAIL $$name: $$(tail -n 1 $$log 2>/dev/null || echo no log)"; failed=$$((failed + 1)); fi; \
	done; \
	grep -h '^target1:' build/results/full/*.log | \
	    awk '{ n += $$2; if (NR == 1 || $$7 < lo) lo = $$7; if ($$9 > hi) hi = $$9 } \
	    END { printf "target1: %d reserved cells, latency min %d max %d cycles\n", n, lo, hi }'; \
	grep -h '^target2:' $(BUILD)/ci/engine-test.log; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# ============================================================================
# Synthesis
# ============================================================================
# Full-size synthesis onto ASAP7 at the slow corner, then worst paths at
# 400 MHz. SYNTH_PORTS=8 gives the size that decides the layout cut.

SYNTH_PORTS ?= 32
SYNTH_OUT   := $(BUILD)/synth_$(SYNTH_PORTS)
ASAP7_LIBS  := $(FLOW_HOME)/platforms/asap7/lib/NLDM

synth:
	mkdir -p $(SYNTH_OUT)/lib
	for lib in $(ASAP7_LIBS)/asap7sc7p5t_*_RVT_SS_*.lib*; do \
	  case $$lib in *.gz) gunzip -c $$lib > $(SYNTH_OUT)/lib/$$(basename $$lib .gz) ;; \
	  *) cp $$lib $(SYNTH_OUT)/lib/ ;; esac; done
	PORTS=$(SYNTH_PORTS) LIB_DIR=$(SYNTH_OUT)/lib OUT=$(SYNTH_OUT) \
	  $(YOSYS) -q -l $(SYNTH_OUT)/yosys.log -c syn/synth.tcl
	LIB_DIR=$(SYNTH_OUT)/lib OUT=$(SYNTH_OUT) sta -no_splash -exit syn/sta.tcl > $(SYNTH_OUT)/sta.log
	grep -A3 "Chip area\|Number of cells" $(SYNTH_OUT)/stat.txt | head -20
	grep -E "^wns|^tns" $(SYNTH_OUT)/timing.txt
