# ----------------------------------------------------------------------------
# Makefile : lint, test, elaboration, formal, mutants, synthesis and layout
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
# module it changes. Paths below the tree are hashed as relative paths, so a
# mutant copy elsewhere still hits the cache of the main build.
export OBJCACHE       ?= $(shell command -v ccache > /dev/null && echo ccache)
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)

.PHONY: all ci lint test model-test elab formal spacing synth pnr clean \
        mutants mutants-lines mutants-draw mutants-draw-credit coverage coverage-report

all: lint test elab

# ============================================================================
# Verilator builds
# ============================================================================
# Verilator only writes the C++, and a sub-make compiles it, so the compile
# jobs come from the job server of the calling make instead of adding to it.
# COVERAGE=1 builds every testbench with line, branch and cover point
# counters, and then each run writes a coverage file next to its log.

COVERAGE      ?= 0
VERILATE_JOBS ?= 2

# Simulations stay single-threaded, because cases and mutants run side by
# side and already fill the cores. Large functions are split across files,
# because one sequential block of the element otherwise becomes a single
# function that gcc takes over 15 minutes to compile.
VERILATOR_BUILD_FLAGS := --main --exe --timing --verilate-jobs $(VERILATE_JOBS) \
                         --output-split-cfuncs 3000 \
                         $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)

verilator_compile = +$(MAKE) --no-print-directory -C $(@D) -f $(notdir $@).mk

coverage_file = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(basename $(1)).dat)

# A build depends on a file holding the COVERAGE setting it was made with.
# The file is rewritten only when the setting changes, which forces the
# rebuild that make could not see otherwise.
coverage_stamp = $(1)/coverage.setting

%/coverage.setting: FORCE
	@mkdir -p $(@D)
	@[ "$$(cat $@ 2> /dev/null)" = "$(COVERAGE)" ] || echo $(COVERAGE) > $@

.PHONY: FORCE
FORCE:

# count_verdicts LOGS: a log passes when its last line is a PASS verdict
define count_verdicts
passed=0; failed=0; \
for log in $(1); do \
    if tail -n 1 $$log 2> /dev/null | grep -q '^PASS '; then passed=$$((passed + 1)); \
    else failed=$$((failed + 1)); fi; \
done; \
echo "$$passed passed, $$failed failed"; \
test $$failed -eq 0
endef

# ============================================================================
# Lint
# ============================================================================
# Verilator -Wall and slang, at production and proof size. Waivers are in
# rtl/eo_lint.vlt, each with its reason. Then every source must equal the
# formatter's output with the style in rtl/verible.flags.

VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FLAGS   := rtl/verible.flags

# The formatter is run without --verify and its output compared, because
# --verify passes a file that Verible cannot parse.
FORMAT_FILES   = $(wildcard rtl/*.sv rtl/adapter/*.sv)

lint:
	$(VERILATOR) --lint-only -Wall rtl/eo_lint.vlt -f rtl/eo_top.f --top-module eo_top
	$(VERILATOR) --lint-only -Wall rtl/eo_lint.vlt -f rtl/eo_top.f --top-module eo_top $(PROOF_PARAMS)
	$(SLANG) -q --top eo_top $(RTL_FILES)
	$(SLANG) -q --top eo_top -DSYNTHESIS $(RTL_FILES)
	$(SLANG) -q --top eo_top $(subst -G,-G ,$(PROOF_PARAMS)) $(RTL_FILES)
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "FAIL format: no $(VERIBLE_FORMAT)"; exit 1; }
	@set -o pipefail; status=0; \
	for file in $(FORMAT_FILES); do \
	    $(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) --failsafe_success=false $$file | \
	        diff -u $$file - || { echo "FAIL format $$file"; status=1; }; \
	done; \
	echo "format: $(words $(FORMAT_FILES)) files checked"; \
	exit $$status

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
include dv/tb/ram/ram.mk
include dv/formal/formal.mk
include dv/gls/gls.mk
include dv/adapter/model/model.mk
include dv/adapter/unit/unit.mk
include dv/adapter/tb/dpll/dpll.mk
include dv/adapter/mutants/mutants.mk
include dv/adapter/adapter.mk
include syn/adapter/synth.mk
include dv/adapter/formal/formal.mk

test: model-test engine-test sched-test ram-test tb-test fa-model-test fa-unit-test fa-dpll-test \
      fa-test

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
# Deliberate one-line bugs from dv/mutants/mutants.tsv, each applied to a
# copy of the sources and run against the test that catches it. Every mutant
# is a target of its own, so mutants run beside the cases, and a kill counts
# in the summary only if the same test passes on the sources as they are.

MUTANT_TABLE  := dv/mutants/mutants.tsv
MUTANT_RUNNER := dv/mutants/eo_run_mutants.py
MUTANT_JOBS   ?= 4

MUTANT_IDS       := $(shell awk -F'\t' '/^M[0-9]/ { print $$1 }' $(MUTANT_TABLE))
MUTANT_TESTS     := $(shell awk -F'\t' '/^M[0-9]/ && $$8 ~ /:/ { print $$8 }' $(MUTANT_TABLE))
MUTANT_RESULTS   := $(MUTANT_IDS:%=$(BUILD)/mutants/%.result)
mutant_baseline = $(if $(filter engine:%,$(1)),$(ENGINE_RESULTS)/$(1:engine:%=%).log, \
                  $(if $(filter sched:%,$(1)),build/sched_results/$(1:sched:%=%).log, \
                  $(if $(filter equiv:%,$(1)),build/equiv/$(1:equiv:%=%)/status, \
                  build/results/$(subst :,/,$(1)).log)))

MUTANT_BASELINES := $(sort $(foreach test,$(MUTANT_TESTS),$(call mutant_baseline,$(test))))

$(BUILD)/mutants/%.result: $(MUTANT_RUNNER) $(wildcard rtl/*.sv) $(TB_SOURCES) $(TB_INCLUDES) \
    $(ENGINE_SOURCES)
	@mkdir -p $(@D)
	+@$(PYTHON) $(MUTANT_RUNNER) --id $* --result $@ > $(basename $@).log 2>&1 || \
	    { cat $(basename $@).log; exit 1; }
	@cat $(basename $@).log

# A mutant waits for the testbench of its own test, because the copy then
# finds every C++ file but the mutated module's in the compiler cache. It
# also needs the case files of that test, which the copy links to.
mutant_needs = $(if $(filter full:% proof:%,$(1)), \
               build/tb_$(firstword $(subst :, ,$(1)))/Veo_tb_top \
               build/cases/$(subst :,/,$(1)).stim, \
               $(if $(filter engine:proof_%,$(1)),$(ENGINE_BUILD)/proof/Veo_engine_tb, \
               $(if $(filter engine:%,$(1)),$(ENGINE_BUILD)/full/Veo_engine_tb)))

$(foreach row,$(shell awk -F'\t' '/^M[0-9]/ { print $$1 "=" $$8 }' $(MUTANT_TABLE)), \
    $(eval $(BUILD)/mutants/$(firstword $(subst =, ,$(row))).result: \
    $(call mutant_needs,$(lastword $(subst =, ,$(row))))))

.PHONY: mutant-summary
mutant-summary: $(MUTANT_RESULTS) $(MUTANT_BASELINES)
	@$(PYTHON) $(MUTANT_RUNNER) --summary

mutants:
	+@$(MAKE) --no-print-directory -k -j $(MUTANT_JOBS) mutant-summary

# Every row's line found by its text, without building
mutants-lines:
	@$(PYTHON) $(MUTANT_RUNNER) --check

# New rows for a unit (make mutants-draw UNIT=name COUNT=n FILES="..."),
# half of them in control logic. Each new row then gets the first candidate
# test that kills it, among those whose own log passes, so the tests must
# have run before the draw.
mutants-draw: build/cases/full/.generated build/cases/proof/.generated
	@test -n "$(UNIT)" && test -n "$(COUNT)" && test -n "$(FILES)" || \
	    { echo "mutants-draw needs UNIT, COUNT and FILES"; exit 1; }
	$(PYTHON) dv/mutants/eo_draw_mutants.py --unit $(UNIT) --count $(COUNT) $(FILES)
	$(PYTHON) $(MUTANT_RUNNER) --unit $(UNIT) --find

# The credit scheduler's share of the table, drawn once its own tests pass
CREDIT_MUTANTS := 4
CREDIT_FILES    = $(filter-out %_checker.sv %_if.sv,$(wildcard rtl/eo_credit_scheduler*.sv))

mutants-draw-credit:
	@test -n "$(CREDIT_FILES)" || { echo "no rtl/eo_credit_scheduler*.sv to draw from"; exit 1; }
	@! grep -q '^M[0-9]*	credit	' $(MUTANT_TABLE) || { echo "credit rows already drawn"; exit 1; }
	+@$(MAKE) --no-print-directory mutants-draw UNIT=credit COUNT=$(CREDIT_MUTANTS) \
	    FILES="$(CREDIT_FILES)"

# ============================================================================
# Coverage
# ============================================================================
# Line, branch and cover point counts of the RTL over the top-level cases and
# the unit testbenches, merged by verilator_coverage. Exclusions are listed
# with their reasons in dv/coverage/exclusions.tsv.

COVERAGE_DIR    := $(BUILD)/coverage
COVERAGE_LOGS   := $(TB_LOGS) $(ENGINE_LOGS) $(SCHED_LOGS)
COVERAGE_TARGET := 90

coverage:
	+@$(MAKE) --no-print-directory -k COVERAGE=1 $(COVERAGE_LOGS); \
	$(MAKE) --no-print-directory COVERAGE=1 coverage-report

coverage-report: $(COVERAGE_LOGS)
	@mkdir -p $(COVERAGE_DIR)
	@$(PYTHON) dv/coverage/eo_coverage.py --target $(COVERAGE_TARGET) --out $(COVERAGE_DIR) \
	    --exclusions dv/coverage/exclusions.tsv $(COVERAGE_LOGS)

# ============================================================================
# Continuous integration
# ============================================================================
# One make runs every step on CI_JOBS jobs, so builds, cases, testbench runs
# and mutants share the cores. Each case, testbench run and mutant counts
# once. Cases in KNOWN_FAILURES are listed in the README known issues and are
# reported without failing the run. CI_COVERAGE=1 builds the testbenches with
# coverage and adds the coverage targets, and CI_FORMAL=1 adds the proofs.

CI_JOBS        ?= 8
CI_COVERAGE    ?= 1
CI_FORMAL      ?= 1
KNOWN_FAILURES :=

CI_CHECKS := lint elab fa-lint fa-elab $(if $(filter 1,$(CI_FORMAL)),formal)
CI_COUNTS := model-test fa-model-test engine-test $(if $(SCHED_LOGS),sched-test) ram-test mutant-summary \
             fa-test fa-unit-test fa-dpll-test fa-mutant-summary \
             $(if $(filter 1,$(CI_COVERAGE)),coverage-report)
CI_STEPS  := $(CI_CHECKS) $(CI_COUNTS)

$(BUILD)/ci/engine-test.status: $(ENGINE_LOGS)
$(BUILD)/ci/sched-test.status: $(SCHED_LOGS)
$(BUILD)/ci/ram-test.status: $(BUILD)/ram_results/ram.log
$(BUILD)/ci/mutant-summary.status: $(MUTANT_RESULTS) $(MUTANT_BASELINES)
$(BUILD)/ci/coverage-report.status: $(COVERAGE_LOGS)
$(BUILD)/ci/fa-unit-test.status: $(FA_UNIT_LOGS)
$(BUILD)/ci/fa-dpll-test.status: $(FA_DPLL_LOGS)
$(BUILD)/ci/fa-mutant-summary.status: $(FA_MUTANT_RESULTS) $(FA_MUTANT_BASELINES)

# A step records its exit status, so a failing step never stops the others
$(CI_STEPS:%=$(BUILD)/ci/%.status): $(BUILD)/ci/%.status:
	@mkdir -p $(@D)
	+@$(MAKE) --no-print-directory $* > $(BUILD)/ci/$*.log 2>&1; echo $$? > $@

# Make starts jobs in the order of this list, so the longest cases and the
# mutants caught by them come first
CI_LONG_CASES := be_credit_outage be_long_queue engine_busy_rules

CI_LONG := $(filter $(CI_LONG_CASES:%=build/results/full/%.log),$(TB_LOGS)) \
           $(foreach row,$(shell awk -F'\t' '/^M[0-9]/ { print $$1 "=" $$8 }' $(MUTANT_TABLE)), \
           $(if $(filter $(CI_LONG_CASES:%=full:%),$(lastword $(subst =, ,$(row)))), \
           $(BUILD)/mutants/$(firstword $(subst =, ,$(row))).result))

.PHONY: ci-steps
ci-steps: $(CI_LONG) $(TB_LOGS) $(CI_STEPS:%=$(BUILD)/ci/%.status)

ci:
	@rm -rf $(BUILD)/ci; mkdir -p $(BUILD)/ci; date +%s > $(BUILD)/ci/start
	+@$(MAKE) --no-print-directory -k -j $(CI_JOBS) COVERAGE=$(CI_COVERAGE) ci-steps \
	    > $(BUILD)/ci/make.log 2>&1; \
	passed=0; failed=0; \
	for step in $(CI_CHECKS); do \
	    if [ "$$(cat $(BUILD)/ci/$$step.status 2> /dev/null)" = 0 ]; then \
	        echo "PASS $$step"; passed=$$((passed + 1)); \
	    else echo "FAIL $$step (log in $(BUILD)/ci/$$step.log)"; failed=$$((failed + 1)); fi; \
	done; \
	for step in $(CI_COUNTS); do \
	    status=$$(cat $(BUILD)/ci/$$step.status 2> /dev/null || echo none); \
	    counts=$$(grep -Eo '[0-9]+ passed, [0-9]+ failed' $(BUILD)/ci/$$step.log 2> /dev/null | \
	        awk '{ p += $$1; f += $$3 } END { print p + 0, f + 0, NR }'); \
	    set -- $$counts; \
	    if [ "$$status" = none ] || [ "$$3" -eq 0 ] || \
	        { [ "$$status" != 0 ] && [ "$$2" -eq 0 ]; }; then \
	        echo "FAIL $$step: no result (logs in $(BUILD)/ci/$$step.log and make.log)"; \
	        failed=$$((failed + 1)); \
	    else echo "$$step: $$1 passed, $$2 failed"; \
	        passed=$$((passed + $$1)); failed=$$((failed + $$2)); fi; \
	done; \
	for name in $(CASES_FULL:%=full/%) $(CASES_PROOF:%=proof/%); do \
	    log=build/results/$$name.log; \
	    if [ -f $$log ] && tail -n 1 $$log | grep -q '^PASS '; then passed=$$((passed + 1)); \
	    elif echo " $(KNOWN_FAILURES) " | grep -q " $$name "; then \
	        echo "known issue $$name: $$(tail -n 1 $$log 2> /dev/null)"; \
	    else echo "FAIL $$name: $$(tail -n 1 $$log 2> /dev/null || echo no log)"; \
	        failed=$$((failed + 1)); fi; \
	done; \
	grep -h '^target1:' build/results/full/*.log 2> /dev/null | \
	    awk '{ n += $$2; if (NR == 1 || $$7 < lo) lo = $$7; if ($$9 > hi) hi = $$9 } \
	    END { printf "target1: %d reserved cells, latency min %d max %d cycles\n", n, lo, hi }'; \
	grep -h '^target2:' $(BUILD)/ci/engine-test.log 2> /dev/null; \
	grep -h '^target4:' build/results/full/be_half_calendar.log 2> /dev/null; \
	grep -h '^coverage:' $(BUILD)/ci/coverage-report.log 2> /dev/null; \
	elapsed=$$(( $$(date +%s) - $$(cat $(BUILD)/ci/start) )); \
	printf "run time: %d min %02d s on %d jobs\n" $$((elapsed / 60)) $$((elapsed % 60)) $(CI_JOBS); \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# ============================================================================
# Synthesis
# ============================================================================
# Full-size synthesis onto ASAP7 at the slow corner, then the worst setup
# and hold paths at 400 MHz. SYNTH_PORTS=8 gives the size that decides the
# layout cut.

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
	sed -n '/^Worst/,/^$$/p' $(SYNTH_OUT)/timing.txt
	grep -E "^wns|^tns" $(SYNTH_OUT)/timing.txt

# ============================================================================
# Layout
# ============================================================================
# The stock OpenROAD flow on one unit at a time, because the eight-port
# element is over 40,000 cells. Yosys cuts each unit out of the element, so
# the flow sees flat ports instead of interfaces. UNIT=name runs one block,
# and the default runs them all, smallest first.

# The crossbar and the credit scheduler are over 40,000 cells at eight ports,
# so they are laid out at four.
PNR_PORTS   := 8
PNR_REDUCED := eo_crossbar eo_credit_scheduler
pnr_ports    = $(if $(filter $(PNR_REDUCED),$(1)),4,$(PNR_PORTS))
PNR_UNITS   := eo_frame_timer eo_calendar_store eo_tx_port eo_rx_port eo_crossbar \
               eo_csr eo_schedule_unit eo_credit_scheduler
PNR_OUT   := $(abspath $(BUILD))/pnr

pnr_flow = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
           DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk UNIT=$(1) WORK_HOME=$(PNR_OUT)/$(1)

pnr:
	@status=0; for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory $(PNR_OUT)/$$unit/result.txt || status=1; \
	done; \
	files=""; for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  file=$$(ls $(PNR_OUT)/$$unit/result.txt $(PNR_OUT)/$$unit/failed.txt 2> /dev/null | head -n 1); \
	  if [ -n "$$file" ]; then files="$$files $$file"; else echo "$$unit not finished"; fi; \
	done; \
	[ -z "$$files" ] || awk -f syn/pnr/table.awk $$files; exit $$status

.PRECIOUS: $(PNR_OUT)/%/unit.v

$(PNR_OUT)/%/unit.v: $(RTL_FILES) syn/pnr/unit.tcl syn/pnr/budgets.py
	mkdir -p $(@D)
	UNIT=$* PORTS=$(call pnr_ports,$*) OUT=$(@D) $(YOSYS) -q -l $(@D)/unit.log -c syn/pnr/unit.tcl

# A block passes with every net routed, no router DRC violation and no
# negative setup or hold slack at either corner. The flow resumes from its
# last finished step, so the run time is summed over the logs of the steps.
# The flow's run target succeeds even when the report step stops, so the
# result is put together in result.tmp and checked with table.awk. A complete
# passing result becomes result.txt, a complete failing one failed.txt, and
# one with a field missing or unreadable neither.
$(PNR_OUT)/%/result.txt: $(PNR_OUT)/%/unit.v syn/pnr/config.mk syn/pnr/pnr.sdc syn/pnr/report.tcl \
    syn/pnr/table.awk
	rm -f $@ $(@D)/failed.txt $(@D)/report.txt $(@D)/result.tmp
	$(call pnr_flow,$*) finish > $(@D)/flow.log 2>&1
	$(call pnr_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr/report.tcl > $(@D)/report.log 2>&1
	cat $(@D)/report.txt > $(@D)/result.tmp
	printf "%-12s %d\n" ports $(call pnr_ports,$*) >> $(@D)/result.tmp
	$(PYTHON) $(FLOW_HOME)/util/genElapsedTime.py -d $(@D)/logs/asap7/$*/base 2> /dev/null | \
	  awk '$$1 == "Total" { printf "%-12s %d\n", "minutes", ($$2 + 59) / 60 }' >> $(@D)/result.tmp
	@awk -f syn/pnr/table.awk $(@D)/result.tmp > /dev/null; status=$$?; \
	case $$status in \
	  0) mv $(@D)/result.tmp $@ ;; \
	  1) cat $(@D)/result.tmp; mv $(@D)/result.tmp $(@D)/failed.txt; exit 1 ;; \
	  *) cat $(@D)/result.tmp; echo "$* result incomplete, kept in $(@D)/result.tmp"; exit 1 ;; \
	esac
