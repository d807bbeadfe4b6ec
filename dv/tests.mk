# ----------------------------------------------------------------------------
# tests.mk : top-level testbench builds and case runs
# ----------------------------------------------------------------------------

# ============================================================================
# Settings
# ============================================================================

TB_DIR        := dv/tb
TB_SOURCES    := $(TB_DIR)/eo_tb_pkg.sv $(TB_DIR)/eo_tb_top.sv
TB_INCLUDES   := $(TB_DIR)/eo_line_card.sv $(TB_DIR)/eo_apb_driver.sv $(TB_DIR)/eo_tx_checker.sv \
                 $(TB_DIR)/eo_be_line_card.sv $(TB_DIR)/eo_be_scoreboard.sv
TB_INCLUDES   += $(TB_DIR)/eo_regs_map.sv $(TB_DIR)/eo_counter_monitor.sv $(TB_DIR)/eo_irq_monitor.sv \
                 $(TB_DIR)/eo_request_tracker.sv $(TB_DIR)/eo_race_monitor.sv
TB_DPI        := $(TB_DIR)/eo_regs_dpi.c
TB_REGS_H     := sw/eo_regs.h
TB_RTL_LIST   ?= rtl/eo_top.f
TB_RTL_FILES  := $(filter %.sv %.v,$(shell cat $(TB_RTL_LIST) 2>/dev/null))
TB_CHECKERS   ?=
TB_GENERATOR  ?= dv/model/eo_gen_cases.py
TB_MODEL      := $(wildcard dv/model/*.py dv/tests/cases/*)
TB_WAIVERS    ?= rtl/eo_lint.vlt
TB_SEED       ?= 1
TB_TIMEOUT    ?= 1800
TB_WALL_LIMIT ?= 14400
TB_PLUSARGS   ?=

CASES_FULL    ?= basic full_port skew_limit switch_last_slot switch_wrap drain \
                 crc_delineation gap gap_race port_reset rst_n rst_n_short registers \
                 credit_pool engine_switch engine_full_port engine_demand_error engine_busy_rules \
                 be_half_calendar be_long_queue be_rebaseline be_port_reset be_idle_crc \
                 be_lead be_lost_grant be_reset_in_flight be_credit_outage be_ring_empty \
                 be_frame_load be_before_switch be_starvation \
                 counters_rate counters_clear counters_best_effort interrupts reset_first_access
CASES_PROOF   ?= basic interrupts be_frame_load be_starvation gap_race rst_n_short \
                 engine_abort_late

TB_VERILATOR_FLAGS := $(VERILATOR_BUILD_FLAGS) --timescale 1ps/1ps --assert -Wall \
                      --x-initial unique --x-assign unique \
                      --top-module eo_tb_top -I$(TB_DIR)

TB_PARAMS_full  := -GPORTS=32 -GBEATS=8 -GSLOTS=1024 -GCONTROL=64
TB_PARAMS_proof := -GPORTS=4 -GBEATS=2 -GSLOTS=16 -GCONTROL=8

TB_LOGS := $(CASES_FULL:%=build/results/full/%.log) \
           $(CASES_PROOF:%=build/results/proof/%.log)

# ============================================================================
# Testbench builds
# ============================================================================

build/tb_full/Veo_tb_top build/tb_proof/Veo_tb_top: build/tb_%/Veo_tb_top: \
    $(TB_RTL_LIST) $(TB_RTL_FILES) $(TB_CHECKERS) $(TB_SOURCES) $(TB_INCLUDES) $(TB_WAIVERS) \
    $(TB_DPI) $(TB_REGS_H)
	@mkdir -p $(@D)
	verilator $(TB_VERILATOR_FLAGS) $(TB_PARAMS_$*) -Mdir $(@D) -o Veo_tb_top \
	    -CFLAGS -I$(abspath $(dir $(TB_REGS_H))) \
	    $(TB_WAIVERS) -f $(TB_RTL_LIST) $(TB_CHECKERS) $(TB_SOURCES) $(TB_DPI)
	$(verilator_compile)

build/tb_full/Veo_tb_top: $(call coverage_stamp,build/tb_full)
build/tb_proof/Veo_tb_top: $(call coverage_stamp,build/tb_proof)

# ============================================================================
# Case files
# ============================================================================

# Each case is written on its own, so cases start as soon as their files
# are ready. Files of a case that the generator refuses are removed.

TB_CASE_MODEL = $(filter-out dv/tests/cases/%,$(TB_MODEL)) $(wildcard dv/tests/cases/_*)

define tb_case_files
build/cases/$(1)/%.stim build/cases/$(1)/%.exp &: $(TB_GENERATOR) $(TB_CASE_MODEL) \
    dv/tests/cases/%.py
	@mkdir -p $$(@D)
	python3 $(TB_GENERATOR) --out $$(@D) --size $(1) --case $$* || \
	    { rm -f $$(@D)/$$*.stim $$(@D)/$$*.exp; exit 1; }
endef

$(eval $(call tb_case_files,full))
$(eval $(call tb_case_files,proof))

.PRECIOUS: build/cases/%.stim build/cases/%.exp

build/cases/full/.generated: $(CASES_FULL:%=build/cases/full/%.stim)
	@touch $@

build/cases/proof/.generated: $(CASES_PROOF:%=build/cases/proof/%.stim)
	@touch $@

# ============================================================================
# Case runs
# ============================================================================
# A run that ends without its own verdict (simulator abort, assertion stop or
# timeout) gets a FAIL line appended, so every log closes with a verdict.
# TB_TIMEOUT limits the CPU time of a run, because a loaded machine would
# stretch a wall-clock limit. A far longer wall-clock limit stays as a guard.

define tb_run
	@mkdir -p $(@D)
	@(ulimit -t $(TB_TIMEOUT); exec timeout $(TB_WALL_LIMIT) $< \
	    +stim=build/cases/$(1)/$*.stim +exp=build/cases/$(1)/$*.exp \
	    +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +verilator+quiet $(TB_PLUSARGS) \
	    $(call coverage_file,$@)) > $@.run 2>&1; \
	status=$$?; \
	if [ $$status -eq 124 ]; then \
	    echo "FAIL $*: timed out after $(TB_WALL_LIMIT) s" >> $@.run; \
	elif [ $$status -eq 152 ] || [ $$status -eq 137 ]; then \
	    echo "FAIL $*: timed out after $(TB_TIMEOUT) s of CPU time" >> $@.run; \
	elif ! tail -n 1 $@.run | grep -Eq '^(PASS $*|FAIL $*: .*)$$'; then \
	    echo "FAIL $*: simulator exited with status $$status" >> $@.run; \
	fi; \
	mv $@.run $@
	@tail -n 1 $@ | sed "s/^/$(1): /"
endef

build/results/full/%.log: build/tb_full/Veo_tb_top build/cases/full/%.stim
	$(call tb_run,full)

build/results/proof/%.log: build/tb_proof/Veo_tb_top build/cases/proof/%.stim
	$(call tb_run,proof)

# ============================================================================
# Summary
# ============================================================================

.PHONY: tb-test
tb-test: $(TB_LOGS)
	@$(call count_verdicts,$(TB_LOGS))
