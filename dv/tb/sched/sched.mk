# ----------------------------------------------------------------------------
# sched.mk : credit scheduler unit testbench builds and runs
# ----------------------------------------------------------------------------

# ============================================================================
# Settings
# ============================================================================

SCHED_DIR     := dv/tb/sched
SCHED_BUILD   ?= $(BUILD)/sched_tb
SCHED_RESULTS ?= $(BUILD)/sched_results
SCHED_TIMEOUT ?= 900

SCHED_INTERFACES := $(addprefix rtl/,eo_timer_if.sv eo_port_ctrl_if.sv eo_event_if.sv \
                    eo_rx_hdr_if.sv eo_cal_sched_if.sv eo_ring_if.sv eo_grant_tx_if.sv)
SCHED_UNIT       := $(filter rtl/eo_sched_%.sv rtl/eo_credit_scheduler.sv,$(RTL_FILES))
SCHED_CHECKER    := $(wildcard rtl/eo_credit_scheduler_checker.sv rtl/eo_ring_write_checker.sv)
SCHED_SOURCES    := rtl/eo_pkg.sv $(SCHED_INTERFACES) rtl/eo_frame_timer.sv $(SCHED_UNIT) \
                    $(SCHED_CHECKER) $(SCHED_DIR)/eo_sched_tb_pkg.sv $(SCHED_DIR)/eo_sched_tb.sv
SCHED_WAIVERS    := rtl/eo_lint.vlt $(SCHED_DIR)/eo_sched_tb.vlt

SCHED_FLAGS := $(VERILATOR_BUILD_FLAGS) --timescale 1ns/1ps --assert -Wall \
               --x-initial unique --x-assign unique \
               --unroll-count 8 --output-split 20000 \
               --top-module eo_sched_tb -y rtl

SCHED_PARAMS_full  := -GPORTS=32 -GSLOTS=1024 -GCONTROL=64 -GBEATS=8
SCHED_PARAMS_proof := -GPORTS=4 -GSLOTS=16 -GCONTROL=8 -GBEATS=2

# Runs as NAME:SIZE:TEST:SEED:SLOTS
SCHED_RUNS := \
    random_1:full:random:1:8000 \
    random_2:full:random:2:8000 \
    random_3:full:random:3:8000 \
    line_card_1:full:line_card:1:8000 \
    lead_min_1:full:lead_min:1:8000 \
    lead_max_1:full:lead_max:1:8000 \
    contention_1:full:contention:1:4000 \
    best_effort_1:full:best_effort:1:8000 \
    ports_1:full:ports:1:8000 \
    reset_1:full:reset:1:8000 \
    errors_1:full:errors:1:6000 \
    flight_1:full:flight:1:4000 \
    ring_edge_1:full:ring_edge:1:2400 \
    no_calendar_1:full:no_calendar:1:2000 \
    blocked_pair_1:full:blocked_pair:1:36864 \
    proof_random_1:proof:random:1:20000 \
    proof_random_2:proof:random:2:20000 \
    proof_line_card_1:proof:line_card:1:8000 \
    proof_contention_1:proof:contention:1:8000 \
    proof_best_effort_1:proof:best_effort:1:8000 \
    proof_reset_1:proof:reset:1:8000 \
    proof_errors_1:proof:errors:1:8000 \
    proof_flight_1:proof:flight:1:8000 \
    proof_outage_1:proof:outage:1:45000 \
    proof_ring_edge_1:proof:ring_edge:1:4000 \
    proof_frame_load_1:proof:frame_load:1:8000 \
    proof_no_calendar_1:proof:no_calendar:1:4000 \
    proof_blocked_pair_1:proof:blocked_pair:1:640

sched_field = $(word $(2),$(subst :, ,$(1)))

# ============================================================================
# Testbench builds
# ============================================================================

$(SCHED_BUILD)/full/Veo_sched_tb $(SCHED_BUILD)/proof/Veo_sched_tb: \
    $(SCHED_BUILD)/%/Veo_sched_tb: $(wildcard rtl/*.sv) $(SCHED_SOURCES) $(SCHED_WAIVERS)
	@mkdir -p $(@D)
	verilator $(SCHED_FLAGS) $(SCHED_PARAMS_$*) -Mdir $(@D) -o Veo_sched_tb \
	    $(SCHED_WAIVERS) $(SCHED_SOURCES) > $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }
	$(verilator_compile) >> $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

$(SCHED_BUILD)/full/Veo_sched_tb: $(call coverage_stamp,$(SCHED_BUILD)/full)
$(SCHED_BUILD)/proof/Veo_sched_tb: $(call coverage_stamp,$(SCHED_BUILD)/proof)

# ============================================================================
# Runs
# ============================================================================
# A run that ends without its own verdict line (simulator abort, assertion
# stop or timeout) gets a FAIL line appended. The line Verilator prints at
# $finish is dropped first, so the verdict stays last.

define sched_run
$(SCHED_RESULTS)/$(call sched_field,$(1),1).log: $(SCHED_BUILD)/$(call sched_field,$(1),2)/Veo_sched_tb
	@mkdir -p $$(@D)
	@timeout $(SCHED_TIMEOUT) $$< +name=$(call sched_field,$(1),1) \
	    +test=$(call sched_field,$(1),3) +seed=$(call sched_field,$(1),4) \
	    +slots=$(call sched_field,$(1),5) $$(call coverage_file,$$@) \
	    +verilator+rand+reset+2 +verilator+seed+$(call sched_field,$(1),4) \
	    +verilator+quiet > $$@.run 2>&1; \
	status=$$$$?; \
	sed -i '/^- .*: Verilog .finish/d' $$@.run; \
	if ! tail -n 1 $$@.run | grep -Eq '^(PASS $(call sched_field,$(1),1)|FAIL $(call sched_field,$(1),1): .*)$$$$'; then \
	    echo "FAIL $(call sched_field,$(1),1): simulator exited with status $$$$status" >> $$@.run; \
	fi; \
	mv $$@.run $$@
	@tail -n 1 $$@
endef

$(foreach run,$(SCHED_RUNS),$(eval $(call sched_run,$(run))))

SCHED_LOGS := $(foreach run,$(SCHED_RUNS),$(SCHED_RESULTS)/$(call sched_field,$(run),1).log)

# ============================================================================
# Summary
# ============================================================================

.PHONY: sched-test

sched-test: $(SCHED_LOGS)
	@$(call count_verdicts,$(SCHED_LOGS))
