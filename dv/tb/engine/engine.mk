# ----------------------------------------------------------------------------
# engine.mk : schedule unit testbench builds, vectors and runs
# ----------------------------------------------------------------------------

# ============================================================================
# Settings
# ============================================================================

ENGINE_DIR       := dv/tb/engine
ENGINE_BUILD     ?= $(BUILD)/engine_tb
ENGINE_VECTORS   ?= $(BUILD)/engine_vectors
ENGINE_RESULTS   ?= $(BUILD)/engine_results
ENGINE_MODEL     := dv/model/eo_schedule_model.py
ENGINE_PROOF_GEN := $(ENGINE_DIR)/eo_engine_proof_vectors.py
ENGINE_CORRUPT   := $(ENGINE_DIR)/eo_engine_corrupt.py
ENGINE_SEED      ?= 1
ENGINE_TIMEOUT   ?= 600

ENGINE_INTERFACES := $(addprefix rtl/,eo_timer_if.sv eo_engine_host_if.sv eo_cal_write_if.sv \
                     eo_cal_host_if.sv eo_cal_xbar_if.sv eo_cal_sched_if.sv eo_perm_if.sv)
ENGINE_CHECKERS   := $(wildcard $(addprefix rtl/,eo_schedule_unit_checker.sv \
                     eo_schedule_engine_checker.sv eo_slot_spreader_checker.sv \
                     eo_calendar_store_checker.sv eo_decomposition_checker.sv))
ENGINE_SOURCES    := rtl/eo_pkg.sv rtl/eo_spread_pkg.sv $(ENGINE_INTERFACES) $(ENGINE_CHECKERS) \
                     $(ENGINE_DIR)/eo_engine_tb_pkg.sv $(ENGINE_DIR)/eo_engine_tb.sv
ENGINE_WAIVERS    := rtl/eo_lint.vlt $(ENGINE_DIR)/eo_engine_tb.vlt

# Units below the schedule unit and the store are found by file name in rtl/
ENGINE_FLAGS := $(VERILATOR_BUILD_FLAGS) --timescale 1ns/1ps --assert -Wall \
                --x-initial unique --x-assign unique \
                --top-module eo_engine_tb -y rtl

ENGINE_PARAMS_full  := -GPORTS=32 -GSLOTS=1024 -GCONTROL=64
ENGINE_PARAMS_proof := -GPORTS=4 -GSLOTS=16 -GCONTROL=8

ENGINE_SEEDS         := 1 2 3 4 5 6 7 8 9 10
ENGINE_PROOF_SEEDS   := 1 2 3 4
ENGINE_SPACING_SEEDS := $(shell seq 1 200)

# ============================================================================
# Testbench builds
# ============================================================================

$(ENGINE_BUILD)/full/Veo_engine_tb $(ENGINE_BUILD)/proof/Veo_engine_tb: \
    $(ENGINE_BUILD)/%/Veo_engine_tb: $(wildcard rtl/*.sv) $(ENGINE_SOURCES) $(ENGINE_WAIVERS)
	@mkdir -p $(@D)
	verilator $(ENGINE_FLAGS) $(ENGINE_PARAMS_$*) -Mdir $(@D) -o Veo_engine_tb \
	    $(ENGINE_WAIVERS) $(ENGINE_SOURCES) > $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }
	$(verilator_compile) >> $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

$(ENGINE_BUILD)/full/Veo_engine_tb: $(call coverage_stamp,$(ENGINE_BUILD)/full)
$(ENGINE_BUILD)/proof/Veo_engine_tb: $(call coverage_stamp,$(ENGINE_BUILD)/proof)

# ============================================================================
# Vectors
# ============================================================================
# Each summary rule writes every file of its prefix, the step cycles in
# .steps.txt included.

$(ENGINE_VECTORS)/seed%.sum.txt: $(ENGINE_MODEL)
	@$(PYTHON) $(ENGINE_MODEL) --seed $* --out $(ENGINE_VECTORS)/seed$* > /dev/null

$(ENGINE_VECTORS)/case_%.sum.txt: $(ENGINE_MODEL)
	@$(PYTHON) $(ENGINE_MODEL) --case $* --out $(ENGINE_VECTORS)/case_$* > /dev/null

$(ENGINE_VECTORS)/proof_seed%.sum.txt: $(ENGINE_MODEL) $(ENGINE_PROOF_GEN)
	@$(PYTHON) $(ENGINE_PROOF_GEN) --seed $* --out $(ENGINE_VECTORS)/proof_seed$* > /dev/null

$(ENGINE_VECTORS)/proof_case_%.sum.txt: $(ENGINE_MODEL) $(ENGINE_PROOF_GEN)
	@$(PYTHON) $(ENGINE_PROOF_GEN) --case $* --out $(ENGINE_VECTORS)/proof_case_$* > /dev/null

# A planted fault in a copy of good vectors, named fault_FAULT__SOURCE

$(ENGINE_VECTORS)/fault_%.sum.txt: $(ENGINE_CORRUPT)
	@$(PYTHON) $(ENGINE_CORRUPT) --fault $(word 1,$(subst __, ,$*)) \
	    --source $(ENGINE_VECTORS)/$(word 2,$(subst __, ,$*)) \
	    --out $(ENGINE_VECTORS)/fault_$* > /dev/null

# ============================================================================
# Runs
# ============================================================================
# engine_case NAME SIZE VECTORS PRELOAD PLUSARGS
# A run that ends without its own verdict line (simulator abort, assertion
# stop or timeout) gets a FAIL line appended. The line Verilator prints at
# $finish is dropped first, so the verdict stays last.

define engine_case
$(ENGINE_RESULTS)/$(1).log: $(ENGINE_BUILD)/$(2)/Veo_engine_tb $(ENGINE_VECTORS)/$(3).sum.txt \
    $(if $(4),$(ENGINE_VECTORS)/$(4).sum.txt)
	@mkdir -p $$(@D)
	@timeout $(ENGINE_TIMEOUT) $$< +name=$(1) +vectors=$(ENGINE_VECTORS)/$(3) \
	    $(if $(4),+preload=$(ENGINE_VECTORS)/$(4)) $(5) $$(call coverage_file,$$@) \
	    +verilator+rand+reset+2 +verilator+seed+$(ENGINE_SEED) +verilator+quiet > $$@.run 2>&1; \
	status=$$$$?; \
	sed -i '/^- .*: Verilog .finish/d' $$@.run; \
	if ! tail -n 1 $$@.run | grep -Eq '^(PASS $(1)|FAIL $(1): .*)$$$$'; then \
	    echo "FAIL $(1): simulator exited with status $$$$status" >> $$@.run; \
	fi; \
	mv $$@.run $$@
	@tail -n 1 $$@
endef

# engine_fault NAME FAULT SOURCE PRELOAD PATTERN
# The run must end in FAIL with an error line matching PATTERN, so the
# verdict is inverted and written as the last line.
define engine_fault
$(ENGINE_VECTORS)/fault_$(2)__$(3).sum.txt: $(ENGINE_VECTORS)/$(3).sum.txt

$(ENGINE_RESULTS)/$(1).log: $(ENGINE_BUILD)/full/Veo_engine_tb \
    $(ENGINE_VECTORS)/fault_$(2)__$(3).sum.txt $(if $(4),$(ENGINE_VECTORS)/$(4).sum.txt)
	@mkdir -p $$(@D)
	@timeout $(ENGINE_TIMEOUT) $$< +name=$(1) +vectors=$(ENGINE_VECTORS)/fault_$(2)__$(3) \
	    $(if $(4),+preload=$(ENGINE_VECTORS)/$(4)) $$(call coverage_file,$$@) \
	    +verilator+rand+reset+2 +verilator+seed+$(ENGINE_SEED) +verilator+quiet > $$@.run 2>&1; \
	sed -i '/^- .*: Verilog .finish/d' $$@.run; \
	if tail -n 1 $$@.run | grep -q '^FAIL $(1): ' && grep -Eq '^ERROR.*$(5)' $$@.run; then \
	    echo "PASS $(1)" >> $$@.run; \
	else \
	    echo "FAIL $(1): planted $(2) fault not reported as '$(5)'" >> $$@.run; \
	fi; \
	mv $$@.run $$@
	@tail -n 1 $$@
endef

ENGINE_PROBE_PERM  := +arm_probe +aborts=6 +abort_seed=1
ENGINE_PROBE_SEED  := +arm_probe +aborts=4 +abort_seed=3
ENGINE_PROBE_PROOF  = +arm_probe +aborts=2 +abort_seed=$(seed)
ENGINE_ABORT_SWEEP := +abort_sweep

$(foreach seed,$(ENGINE_SEEDS),$(eval $(call engine_case,seed$(seed),full,seed$(seed),,+spacing)))
$(eval $(call engine_case,zero,full,case_zero,,))
$(eval $(call engine_case,single_perm,full,case_single_perm,,$(ENGINE_PROBE_PERM)))
$(eval $(call engine_case,full_port,full,case_full_port,,+spacing))
$(eval $(call engine_case,row_over,full,case_row_over,case_full_port,))
$(eval $(call engine_case,column_over,full,case_column_over,case_single_perm,))
$(eval $(call engine_case,seed3_abort,full,seed3,,$(ENGINE_PROBE_SEED)))
$(foreach seed,$(ENGINE_PROOF_SEEDS),\
    $(eval $(call engine_case,proof_seed$(seed),proof,proof_seed$(seed),,$(ENGINE_PROBE_PROOF))))
$(eval $(call engine_case,proof_row_over,proof,proof_case_row_over,proof_seed1,))
$(eval $(call engine_case,proof_column_over,proof,proof_case_column_over,proof_seed2,))
$(eval $(call engine_case,proof_late_abort,proof,proof_case_late_abort,,$(ENGINE_ABORT_SWEEP) +start_cycle=3))
$(eval $(call engine_case,proof_late_abort_5,proof,proof_case_late_abort,,$(ENGINE_ABORT_SWEEP) +start_cycle=5))

# Error lines that each planted fault must produce
ENGINE_SEEN_RESERVED := shadow row 633 after
ENGINE_SEEN_SELECT   := write to row 633 .spread
ENGINE_SEEN_COUNT    := perm_count [0-9]+. expected [0-9]+$$$$
ENGINE_SEEN_STEPS    := first row presented in cycle 2525 of the run. expected 2524
ENGINE_SEEN_INDEX    := error_index 17. expected 18

$(eval $(call engine_fault,fault_reserved_bit,reserved_bit,seed1,,$(ENGINE_SEEN_RESERVED)))
$(eval $(call engine_fault,fault_select_bit,select_bit,seed2,,$(ENGINE_SEEN_SELECT)))
$(eval $(call engine_fault,fault_perm_count,perm_count,seed1,,$(ENGINE_SEEN_COUNT)))
$(eval $(call engine_fault,fault_step_cycles,step_cycles,seed1,,$(ENGINE_SEEN_STEPS)))
$(eval $(call engine_fault,fault_error_index,error_index,case_row_over,case_full_port,$(ENGINE_SEEN_INDEX)))

$(foreach seed,$(ENGINE_SPACING_SEEDS),\
    $(eval $(call engine_case,spacing/seed$(seed),full,seed$(seed),,+spacing)))

ENGINE_LOGS := $(addprefix $(ENGINE_RESULTS)/, \
    $(ENGINE_SEEDS:%=seed%.log) zero.log single_perm.log full_port.log row_over.log \
    column_over.log seed3_abort.log $(ENGINE_PROOF_SEEDS:%=proof_seed%.log) \
    proof_row_over.log proof_column_over.log proof_late_abort.log proof_late_abort_5.log \
    fault_reserved_bit.log fault_select_bit.log fault_perm_count.log fault_step_cycles.log \
    fault_error_index.log)
ENGINE_TARGET2_LOGS := $(ENGINE_SEEDS:%=$(ENGINE_RESULTS)/seed%.log)
ENGINE_SPACING_LOGS := $(ENGINE_SPACING_SEEDS:%=$(ENGINE_RESULTS)/spacing/seed%.log)

# ============================================================================
# Summaries
# ============================================================================

.PHONY: engine-test engine-spacing

engine-test: $(ENGINE_LOGS)
	@awk '/^target2:/ { if ($$3 + 0 > p) p = $$3 + 0; if ($$5 + 0 > c) c = $$5 + 0 } \
	    END { printf "target2: perm_count max %d, cycles max %d\n", p, c }' \
	    $(ENGINE_TARGET2_LOGS)
	@$(call count_verdicts,$(ENGINE_LOGS))

# Target 3 is measured on the calendars read back from the RTL
engine-spacing: $(ENGINE_SPACING_LOGS)
	@$(call count_verdicts,$(ENGINE_SPACING_LOGS)); verdicts=$$?; \
	awk '/^miss / { per_input[$$3]++ } \
	    /^target3:/ { connections += $$3; misses += $$5 } \
	    END { for (i = 0; i < 32; i++) printf "input %2d: %d misses\n", i, per_input[i]; \
	          share = 100 * (connections - misses) / connections; \
	          printf "target3: %d of %d connections without a miss (%.3f %%), limit 95 %%\n", \
	              connections - misses, connections, share; \
	          exit share < 95 }' $(ENGINE_SPACING_LOGS) && \
	test $$verdicts -eq 0
