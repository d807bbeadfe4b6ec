# ----------------------------------------------------------------------------
# dpll.mk : clock recovery unit testbench cases, builds and runs
# ----------------------------------------------------------------------------

# ============================================================================
# Settings
# ============================================================================
# The fragment also runs on its own (make -f dv/adapter/tb/dpll/dpll.mk
# fa-dpll-test), so it sets what the top Makefile would otherwise give it.

BUILD         ?= build
PYTHON        ?= python3
VERILATOR     ?= verilator
export OBJCACHE ?= $(shell command -v ccache > /dev/null && echo ccache)

FA_DPLL_DIR     := dv/adapter/tb/dpll
FA_DPLL_BUILD   := $(BUILD)/fa_dpll
FA_DPLL_GEN     := $(FA_DPLL_DIR)/eo_fa_dpll_gen.py
FA_DPLL_TIMEOUT ?= 1200

# FA_DPLL_RTL_DIR=folder runs the testbench on a unit held elsewhere
FA_DPLL_RTL_DIR ?= rtl/adapter
FA_DPLL_RTL     ?= $(filter-out %_if.sv %_checker.sv,$(wildcard $(FA_DPLL_RTL_DIR)/eo_fa_dpll*.sv))
FA_DPLL_CHECKER ?= $(wildcard $(FA_DPLL_RTL_DIR)/eo_fa_dpll*_checker.sv)
FA_DPLL_WAIVERS := rtl/eo_lint.vlt $(wildcard $(FA_DPLL_RTL_DIR)/eo_fa_lint.vlt) \
                   $(FA_DPLL_DIR)/eo_fa_dpll_tb.vlt
FA_DPLL_SOURCES := rtl/eo_pkg.sv rtl/adapter/eo_fa_pkg.sv \
                   $(addprefix rtl/adapter/,eo_fa_timer_if.sv eo_fa_config_if.sv \
                   eo_fa_sample_if.sv eo_fa_nco_if.sv eo_fa_dpll_host_if.sv) \
                   rtl/eo_ram_1r1w.sv rtl/eo_ram_sp.sv $(FA_DPLL_RTL) $(FA_DPLL_CHECKER) \
                   $(FA_DPLL_DIR)/eo_fa_dpll_tb.sv

FA_DPLL_FLAGS := --main --exe --timing --timescale 1ns/1ps --assert -Wall \
                 --x-initial unique --x-assign unique --top-module eo_fa_dpll_tb \
                 --output-split-cfuncs 3000 -Wno-fatal

FA_DPLL_PARAMS_full  := -GCHANNELS=64 -GSLOTS=1024
FA_DPLL_PARAMS_proof := -GCHANNELS=4 -GSLOTS=16

# Each case lists the sizes it is built for
fa_dpll_case_sizes = $(shell sed -n 's/^SIZES *= *(\(.*\))/\1/p' $(FA_DPLL_DIR)/cases/$(1).py)
FA_DPLL_CASE_NAMES := $(basename $(notdir $(wildcard $(FA_DPLL_DIR)/cases/*.py)))
FA_DPLL_CASES_full  := $(foreach c,$(FA_DPLL_CASE_NAMES),\
                       $(if $(findstring "full",$(call fa_dpll_case_sizes,$(c))),$(c)))
FA_DPLL_CASES_proof := $(foreach c,$(FA_DPLL_CASE_NAMES),\
                       $(if $(findstring "proof",$(call fa_dpll_case_sizes,$(c))),$(c)))

FA_DPLL_LOGS := $(FA_DPLL_CASES_full:%=$(FA_DPLL_BUILD)/results/full/%.log) \
                $(FA_DPLL_CASES_proof:%=$(FA_DPLL_BUILD)/results/proof/%.log)

.PHONY: fa-dpll-test fa-dpll-logs fa-dpll-cases fa-dpll-build

# ============================================================================
# Case files
# ============================================================================
# A refused case leaves no files, so no run can take stale ones.

define fa_dpll_case_files
$(FA_DPLL_BUILD)/cases/$(1)/%.stim $(FA_DPLL_BUILD)/cases/$(1)/%.exp &: $(FA_DPLL_GEN) \
    $(FA_DPLL_DIR)/cases/%.py dv/adapter/model/eo_fa_dpll_model.py
	@mkdir -p $$(@D)
	@$(PYTHON) $(FA_DPLL_GEN) --case $$* --size $(1) --out $$(@D) > $$(@D)/$$*.gen.log 2>&1; \
	    status=$$$$?; cat $$(@D)/$$*.gen.log; \
	    if [ $$$$status -ne 0 ]; then rm -f $$(@D)/$$*.stim $$(@D)/$$*.exp; exit 1; fi
endef

$(eval $(call fa_dpll_case_files,full))
$(eval $(call fa_dpll_case_files,proof))

FA_DPLL_CASE_FILES := $(foreach size,full proof,$(foreach suffix,stim exp, \
                      $(FA_DPLL_CASES_$(size):%=$(FA_DPLL_BUILD)/cases/$(size)/%.$(suffix))))

.SECONDARY: $(FA_DPLL_CASE_FILES)

fa-dpll-cases: $(FA_DPLL_CASE_FILES)

# ============================================================================
# Testbench builds
# ============================================================================

FA_DPLL_TBS := $(FA_DPLL_BUILD)/tb_full/Veo_fa_dpll_tb $(FA_DPLL_BUILD)/tb_proof/Veo_fa_dpll_tb

$(FA_DPLL_TBS): $(FA_DPLL_BUILD)/tb_%/Veo_fa_dpll_tb: $(FA_DPLL_SOURCES) $(FA_DPLL_DIR)/dpll.mk \
    $(FA_DPLL_WAIVERS)
	@test -n "$(FA_DPLL_RTL)" || { echo "no clock recovery RTL in $(FA_DPLL_RTL_DIR)"; \
	    exit 1; }
	@mkdir -p $(@D)
	$(VERILATOR) $(FA_DPLL_FLAGS) $(FA_DPLL_PARAMS_$*) -Mdir $(@D) -o Veo_fa_dpll_tb \
	    $(FA_DPLL_WAIVERS) $(FA_DPLL_SOURCES) > $(@D)/build.log 2>&1 || \
	    { cat $(@D)/build.log; exit 1; }
	@grep '^%Warning' $(@D)/build.log || true
	+$(MAKE) --no-print-directory -C $(@D) -f Veo_fa_dpll_tb.mk >> $(@D)/build.log 2>&1 || \
	    { cat $(@D)/build.log; exit 1; }

fa-dpll-build: $(FA_DPLL_TBS)

# ============================================================================
# Runs
# ============================================================================
# A run that ends without its own verdict line, or that printed a simulator
# error or a failed assertion, gets a FAIL line appended. The line Verilator
# prints at $finish is dropped first, so the verdict stays last.

define fa_dpll_run
$(FA_DPLL_BUILD)/results/$(1)/%.log: $(FA_DPLL_BUILD)/tb_$(1)/Veo_fa_dpll_tb \
    $(FA_DPLL_BUILD)/cases/$(1)/%.stim $(FA_DPLL_BUILD)/cases/$(1)/%.exp
	@mkdir -p $$(@D)
	@seed=$$$$(( $$$$(echo $$* | cksum | cut -d ' ' -f 1) % 1000000 + 1 )); \
	timeout $(FA_DPLL_TIMEOUT) $$< +name=$(1)/$$* +stim=$(FA_DPLL_BUILD)/cases/$(1)/$$*.stim \
	    +exp=$(FA_DPLL_BUILD)/cases/$(1)/$$*.exp +verilator+rand+reset+2 \
	    +verilator+seed+$$$$seed +verilator+quiet > $$@.run 2>&1; \
	status=$$$$?; \
	sed -i '/^- .*: Verilog .finish/d' $$@.run; \
	if ! tail -n 1 $$@.run | grep -Eq '^(PASS|FAIL) $(1)/$$*'; then \
	    echo "FAIL $(1)/$$*: simulator exited with status $$$$status" >> $$@.run; \
	elif grep -q '^%Error\|^%Warning\|Assertion failed' $$@.run; then \
	    echo "FAIL $(1)/$$*: simulator error or assertion" >> $$@.run; \
	fi; \
	mv $$@.run $$@
	@tail -n 1 $$@
endef

$(eval $(call fa_dpll_run,full))
$(eval $(call fa_dpll_run,proof))

# ============================================================================
# Summary
# ============================================================================
# Each case at each size counts once, and a run that could not be built or
# generated counts as failed

FA_DPLL_MAKEFILE := $(firstword $(MAKEFILE_LIST))

fa-dpll-logs: $(FA_DPLL_LOGS)

fa-dpll-test:
	+@$(MAKE) --no-print-directory -f $(FA_DPLL_MAKEFILE) -k fa-dpll-logs; \
	passed=0; failed=0; \
	for log in $(FA_DPLL_LOGS); do \
	    if tail -n 1 $$log 2> /dev/null | grep -q '^PASS '; then passed=$$((passed + 1)); \
	    else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# ============================================================================
# Sensitivity
# ============================================================================
# Each rule that a case aims at, changed in the model, must fail the case on
# a unit that passes it

.PHONY: fa-dpll-sensitivity

fa-dpll-sensitivity: $(FA_DPLL_TBS)
	@$(PYTHON) $(FA_DPLL_DIR)/eo_fa_dpll_sensitivity.py --build $(FA_DPLL_BUILD) \
	    --out $(FA_DPLL_BUILD)/sensitivity
