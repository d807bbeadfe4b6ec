# ----------------------------------------------------------------------------
# adapter.mk : adapter lint, elaboration and testbench runs
# ----------------------------------------------------------------------------

# ============================================================================
# Settings
# ============================================================================

BUILD                 ?= build
VERILATOR             ?= verilator
YOSYS                 ?= yosys
SLANG                 ?= slang
VERILATOR_BUILD_FLAGS ?= --main --exe --timing

FA_RTL_LIST      ?= rtl/adapter/eo_fa_top.f
FA_RTL_FILES      = $(filter %.sv %.v,$(shell cat $(FA_RTL_LIST) 2> /dev/null))
FA_ELEMENT_LIST  := rtl/eo_top.f
FA_ELEMENT_FILES := $(filter %.sv %.v,$(shell cat $(FA_ELEMENT_LIST)))
FA_PROOF_PARAMS  := -GCHANNELS=4 -GBEATS=2 -GSLOTS=16 -GCONTROL=8 -GBUFFER_WORDS=32

# The adapter reuses the element's package, RAM wrappers and counter block,
# whose waivers stay in the element's file
FA_WAIVERS       := $(wildcard rtl/eo_lint.vlt rtl/adapter/eo_fa_lint.vlt)

# The makefile that includes this one, for the case runs of fa-test
FA_TOP_MAKEFILE  := $(firstword $(MAKEFILE_LIST))

# Files of both lists once each, in the order of their first mention
fa_unique = $(if $(1),$(firstword $(1)) $(call fa_unique,$(filter-out $(firstword $(1)),$(1))))

# ============================================================================
# Lint
# ============================================================================
# Verilator -Wall and slang, at production and proof size.

.PHONY: fa-lint fa-elab fa-test

fa-lint:
	$(VERILATOR) --lint-only -Wall $(FA_WAIVERS) -f $(FA_RTL_LIST) --top-module eo_fa_top
	$(VERILATOR) --lint-only -Wall $(FA_WAIVERS) -f $(FA_RTL_LIST) --top-module eo_fa_top \
	    $(FA_PROOF_PARAMS)
	$(SLANG) -q --top eo_fa_top $(FA_RTL_FILES)
	$(SLANG) -q --top eo_fa_top -DSYNTHESIS $(FA_RTL_FILES)
	$(SLANG) -q --top eo_fa_top $(subst -G,-G ,$(FA_PROOF_PARAMS)) $(FA_RTL_FILES)

# ============================================================================
# Elaboration
# ============================================================================
# Yosys reads the synthesis view at both sizes and must find no latch, no
# combinational loop and no undriven or multiply driven net.

FA_ELAB_CHECKS := hierarchy -check -top eo_fa_top; proc; flatten; opt_clean; \
                  check -assert -noinit; \
                  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr

FA_ELAB_READ   := read_slang -DSYNTHESIS -f $(FA_RTL_LIST) --top eo_fa_top

fa-elab:
	@mkdir -p $(BUILD)/fa_elab
	$(YOSYS) -q -l $(BUILD)/fa_elab/full.log -p '$(FA_ELAB_READ); $(FA_ELAB_CHECKS)'
	$(YOSYS) -q -l $(BUILD)/fa_elab/proof.log \
	    -p '$(FA_ELAB_READ) $(subst -G,-G ,$(FA_PROOF_PARAMS)); $(FA_ELAB_CHECKS)'

# ============================================================================
# Testbench builds
# ============================================================================
# The proof build holds two elements of the proof size, which join the two
# adapters of a two-adapter case. The full build plays every case from its
# records alone.

FA_TB_DIR      := dv/adapter/tb
FA_TB_SOURCES  := $(FA_TB_DIR)/eo_fa_tb_pkg.sv $(FA_TB_DIR)/eo_fa_tb_top.sv
FA_TB_INCLUDES := $(FA_TB_DIR)/eo_fa_case.sv $(FA_TB_DIR)/eo_fa_apb.sv \
                  $(FA_TB_DIR)/eo_fa_bench.sv $(FA_TB_DIR)/eo_fa_fabric.sv
FA_TB_DPI      := $(FA_TB_DIR)/eo_fa_regs_dpi.c
FA_TB_HEADERS  := sw/eo_fa_regs.h sw/eo_regs.h
FA_TB_WAIVERS  := $(wildcard rtl/eo_lint.vlt rtl/adapter/eo_fa_lint.vlt $(FA_TB_DIR)/eo_fa_tb.vlt)
FA_TB_SEED     ?= 1
FA_TB_TIMEOUT  ?= 7200
FA_TB_WALL     ?= 21600
FA_TB_PLUSARGS ?=

FA_TB_FLAGS := $(VERILATOR_BUILD_FLAGS) --timescale 1ps/1ps --assert -Wall \
               --x-initial unique --x-assign unique -Wno-fatal --top-module eo_fa_tb_top \
               -I$(FA_TB_DIR)

FA_TB_PARAMS_full  :=
FA_TB_PARAMS_proof := $(FA_PROOF_PARAMS) -GFABRIC=1

FA_TB_FILES = $(call fa_unique,$(FA_RTL_FILES) $(FA_ELEMENT_FILES))

$(BUILD)/fa_tb_full/Veo_fa_tb_top $(BUILD)/fa_tb_proof/Veo_fa_tb_top: \
    $(BUILD)/fa_tb_%/Veo_fa_tb_top: $(FA_RTL_LIST) $(FA_RTL_FILES) $(FA_ELEMENT_FILES) \
    $(FA_TB_SOURCES) $(FA_TB_INCLUDES) $(FA_TB_DPI) $(FA_TB_HEADERS) $(FA_TB_WAIVERS)
	@mkdir -p $(@D)
	$(VERILATOR) $(FA_TB_FLAGS) $(FA_TB_PARAMS_$*) -Mdir $(@D) -o Veo_fa_tb_top \
	    -CFLAGS -I$(abspath sw) $(FA_TB_WAIVERS) $(FA_TB_FILES) $(FA_TB_SOURCES) $(FA_TB_DPI)
	+$(MAKE) --no-print-directory -C $(@D) -f Veo_fa_tb_top.mk

# ============================================================================
# Case runs
# ============================================================================
# A run that ends without its own verdict (simulator abort, assertion stop or
# timeout) gets a FAIL line appended, so every log closes with a verdict.
# FA_TB_TIMEOUT limits the CPU time of a run, and the wall-clock limit stays
# as a guard on a loaded machine.

define fa_run
	@mkdir -p $(@D)
	@(ulimit -t $(FA_TB_TIMEOUT); exec timeout $(FA_TB_WALL) $< \
	    +stim=$(BUILD)/fa_cases/$(1)/$*.stim +exp=$(BUILD)/fa_cases/$(1)/$*.exp +name=$* \
	    +verilator+rand+reset+2 +verilator+seed+$(FA_TB_SEED) +verilator+quiet \
	    $(FA_TB_PLUSARGS)) > $@.run 2>&1; \
	status=$$?; \
	if [ $$status -eq 124 ]; then \
	    echo "FAIL $*: timed out after $(FA_TB_WALL) s" >> $@.run; \
	elif [ $$status -eq 152 ] || [ $$status -eq 137 ]; then \
	    echo "FAIL $*: timed out after $(FA_TB_TIMEOUT) s of CPU time" >> $@.run; \
	elif ! tail -n 1 $@.run | grep -Eq '^(PASS $*|FAIL $*: .*)$$'; then \
	    echo "FAIL $*: simulator exited with status $$status" >> $@.run; \
	fi; \
	mv $@.run $@
	@tail -n 1 $@ | sed "s/^/$(1): /"
endef

$(BUILD)/fa_results/full/%.log: $(BUILD)/fa_tb_full/Veo_fa_tb_top $(BUILD)/fa_cases/full/%.stim
	$(call fa_run,full)

$(BUILD)/fa_results/proof/%.log: $(BUILD)/fa_tb_proof/Veo_fa_tb_top $(BUILD)/fa_cases/proof/%.stim
	$(call fa_run,proof)

# ============================================================================
# Summary
# ============================================================================
# Every case runs again. A case whose files or testbench did not build gets
# a FAIL log, so it counts as failed.

FA_LOGS := $(FA_CASES_FULL:%=$(BUILD)/fa_results/full/%.log) \
           $(FA_CASES_PROOF:%=$(BUILD)/fa_results/proof/%.log)

fa-test:
	@rm -rf $(BUILD)/fa_results
	-@+$(MAKE) --no-print-directory -f $(FA_TOP_MAKEFILE) -k $(FA_LOGS)
	@for log in $(FA_LOGS); do \
	    if [ ! -s $$log ]; then \
	        mkdir -p $$(dirname $$log); \
	        echo "FAIL $$(basename $$log .log): case files or testbench did not build" > $$log; \
	        echo "$$(basename $$(dirname $$log)): FAIL $$(basename $$log .log): not run"; \
	    fi; \
	done
	@passed=0; failed=0; \
	for log in $(FA_LOGS); do \
	    if tail -n 1 $$log | grep -q '^PASS '; then passed=$$((passed + 1)); \
	    else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
