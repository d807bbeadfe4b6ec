# ----------------------------------------------------------------------------
# mutants.mk : fabric adapter mutant draw and runs
# ----------------------------------------------------------------------------

# ============================================================================
# Settings
# ============================================================================

FA_MUTANT_TABLE  := dv/adapter/mutants/mutants.tsv
FA_MUTANT_RUNNER := dv/mutants/eo_run_mutants.py
FA_MUTANT_DRAW   := dv/mutants/eo_draw_mutants.py
FA_MUTANT_BUILD  := $(BUILD)/fa_mutants
FA_MUTANT_JOBS   ?= 4

# The draw covers every unit of the adapter with its own modules, in the
# order of the interface specification. Checkers, interfaces, packages and
# the top are left out.
FA_MUTANT_COUNT := 30
FA_MUTANT_SEED  := euphonia-otn-adapter
FA_MUTANT_UNITS := \
    timer=rtl/adapter/eo_fa_timer.sv \
    link_rx=rtl/adapter/eo_fa_link_rx.sv \
    slot_maps=rtl/adapter/eo_fa_slot_maps.sv \
    ingress=rtl/adapter/eo_fa_ingress.sv \
    segmenter=rtl/adapter/eo_fa_segmenter.sv \
    reassembler=rtl/adapter/eo_fa_reassembler.sv \
    dpll=rtl/adapter/eo_fa_dpll.sv,rtl/adapter/eo_fa_dpll_nco.sv,rtl/adapter/eo_fa_dpll_pipeline.sv,rtl/adapter/eo_fa_dpll_holdover.sv \
    playout=rtl/adapter/eo_fa_playout.sv,rtl/adapter/eo_fa_playout_arbiter.sv \
    csr=rtl/adapter/eo_fa_csr.sv,rtl/adapter/eo_fa_csr_alarms.sv,rtl/adapter/eo_fa_csr_channels.sv,rtl/adapter/eo_fa_csr_decode.sv

# ============================================================================
# Rows
# ============================================================================
# unit:NAME is the unit testbench run NAME, and dpll:SIZE/CASE a clock
# recovery testbench case

FA_MUTANT_ROWS    := $(shell awk -F'\t' '/^FA[0-9]/ { print $$1 "=" $$8 }' $(FA_MUTANT_TABLE) \
                     2> /dev/null)
FA_MUTANT_IDS     := $(foreach row,$(FA_MUTANT_ROWS),$(firstword $(subst =, ,$(row))))
FA_MUTANT_RESULTS := $(FA_MUTANT_IDS:%=$(FA_MUTANT_BUILD)/%.result)

fa_mutant_test = $(lastword $(subst =, ,$(1)))
fa_mutant_baseline = $(if $(filter unit:%,$(1)),$(FA_UNIT_BUILD)/$(1:unit:%=%).log, \
                     $(if $(filter dpll:%,$(1)),$(FA_DPLL_BUILD)/results/$(1:dpll:%=%).log))

FA_MUTANT_BASELINES := $(sort $(foreach row,$(FA_MUTANT_ROWS), \
                       $(call fa_mutant_baseline,$(call fa_mutant_test,$(row)))))

# A mutant waits for the testbench and case file of its own test, so the copy
# finds every C++ file but the mutated module's in the compiler cache
fa_unit_build_of = $(foreach run,$(FA_UNIT_RUNS),$(if $(filter $(1),$(call fa_unit_field,$(run),1)), \
                   $(FA_UNIT_BUILD)/tb_$(call fa_unit_field,$(run),2)/Vtb \
                   $(if $(call fa_unit_field,$(run),3), \
                   $(FA_UNIT_BUILD)/cases/$(call fa_unit_field,$(run),3).cyc)))
fa_mutant_needs = $(if $(filter unit:%,$(1)),$(call fa_unit_build_of,$(1:unit:%=%)), \
                  $(if $(filter dpll:%,$(1)), \
                  $(FA_DPLL_BUILD)/tb_$(firstword $(subst /, ,$(1:dpll:%=%)))/Veo_fa_dpll_tb \
                  $(FA_DPLL_BUILD)/cases/$(1:dpll:%=%).stim $(FA_DPLL_BUILD)/cases/$(1:dpll:%=%).exp))

$(FA_MUTANT_BUILD)/%.result: $(FA_MUTANT_RUNNER) $(wildcard rtl/adapter/*.sv) \
    $(wildcard dv/adapter/unit/*/*.sv) $(FA_DPLL_DIR)/eo_fa_dpll_tb.sv
	@mkdir -p $(@D)
	+@$(PYTHON) $(FA_MUTANT_RUNNER) --table $(FA_MUTANT_TABLE) --id $* --result $@ \
	    > $(basename $@).log 2>&1 || { cat $(basename $@).log; exit 1; }
	@cat $(basename $@).log

$(foreach row,$(FA_MUTANT_ROWS),$(eval $(FA_MUTANT_BUILD)/$(firstword $(subst =, ,$(row))).result: \
    $(call fa_mutant_needs,$(call fa_mutant_test,$(row)))))

# ============================================================================
# Targets
# ============================================================================
# fa-mutants runs every row in parallel and closes with the count line. A
# kill counts only when the same test passes on the sources as they are.

.PHONY: fa-mutants fa-mutant-summary fa-mutants-lines fa-mutants-draw fa-mutants-find

fa-mutant-summary: $(FA_MUTANT_RESULTS) $(FA_MUTANT_BASELINES)
	@$(PYTHON) $(FA_MUTANT_RUNNER) --table $(FA_MUTANT_TABLE) --summary

fa-mutants:
	+@$(MAKE) --no-print-directory -k -j $(FA_MUTANT_JOBS) fa-mutant-summary

# Every row's line found by its text, without building
fa-mutants-lines:
	@$(PYTHON) $(FA_MUTANT_RUNNER) --table $(FA_MUTANT_TABLE) --check

# The table is drawn once, and later draws only add rows
fa-mutants-draw:
	@! test -s $(FA_MUTANT_TABLE) || { echo "$(FA_MUTANT_TABLE) is already drawn"; exit 1; }
	$(PYTHON) $(FA_MUTANT_DRAW) --table $(FA_MUTANT_TABLE) --prefix FA --count $(FA_MUTANT_COUNT) \
	    --seed $(FA_MUTANT_SEED) $(addprefix --share ,$(FA_MUTANT_UNITS))

# Each row without a test gets the first candidate that kills it, among the
# runs whose own log passes
fa-mutants-find: $(FA_UNIT_LOGS) $(FA_DPLL_LOGS)
	$(PYTHON) $(FA_MUTANT_RUNNER) --table $(FA_MUTANT_TABLE) --jobs $(FA_MUTANT_JOBS) --find
