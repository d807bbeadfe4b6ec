# ----------------------------------------------------------------------------
# unit.mk : adapter unit testbench builds, runs and lint
# ----------------------------------------------------------------------------

# ============================================================================
# Settings
# ============================================================================

FA_UNIT_DIR        := dv/adapter/unit
FA_UNIT_BUILD      := $(BUILD)/fa_unit
FA_UNIT_TIMEOUT    ?= 900
FA_UNIT_WALL_LIMIT ?= 3600

FA_UNIT_PROOF := -GCHANNELS=4,-GBEATS=2,-GSLOTS=16,-GCONTROL=8,-GBUFFER_WORDS=32
FA_UNIT_FULL  := -GCHANNELS=64,-GBEATS=8,-GSLOTS=1024,-GCONTROL=64,-GBUFFER_WORDS=2048

fa_comma := ,
fa_unit_field = $(word $(2),$(subst :, ,$(1)))

FA_UNIT_WAIVERS    := rtl/eo_lint.vlt rtl/adapter/eo_fa_lint.vlt $(FA_UNIT_DIR)/unit.vlt
FA_RECEIVE_WAIVERS := $(FA_UNIT_WAIVERS)
FA_MAPS_WAIVERS    := $(FA_UNIT_WAIVERS)
FA_CSR_WAIVERS     := $(FA_UNIT_WAIVERS)

# The egress and ingress testbenches are built without lint warnings, and
# their RTL is linted with -Wall in runs of its own below
FA_UNIT_FLAGS       := $(VERILATOR_BUILD_FLAGS) --assert --x-initial unique --x-assign unique
FA_UNIT_TIMED_FLAGS := $(FA_UNIT_FLAGS) --timescale 1ns/1ps
FA_UNIT_QUIET_FLAGS := $(FA_UNIT_FLAGS) -Wno-lint -Wno-style

# ============================================================================
# Sources
# ============================================================================

FA_RECEIVE_SOURCES := rtl/eo_pkg.sv rtl/adapter/eo_fa_pkg.sv rtl/adapter/eo_fa_timer_if.sv \
                      rtl/adapter/eo_fa_rx_header_if.sv rtl/adapter/eo_fa_cell_if.sv \
                      rtl/adapter/eo_fa_config_if.sv rtl/adapter/eo_fa_event_if.sv \
                      rtl/eo_ram_1r1w.sv rtl/adapter/eo_fa_timer.sv rtl/adapter/eo_fa_link_rx.sv \
                      rtl/adapter/eo_fa_timer_checker.sv rtl/adapter/eo_fa_link_rx_checker.sv \
                      $(FA_UNIT_DIR)/link_rx/eo_fa_receive_tb.sv

FA_MAPS_SOURCES := rtl/eo_pkg.sv rtl/adapter/eo_fa_pkg.sv rtl/adapter/eo_fa_timer_if.sv \
                   rtl/adapter/eo_fa_map_host_if.sv rtl/adapter/eo_fa_map_row_if.sv \
                   rtl/eo_ram_sp.sv rtl/adapter/eo_fa_slot_maps.sv \
                   rtl/adapter/eo_fa_slot_maps_checker.sv \
                   $(FA_UNIT_DIR)/slot_maps/eo_fa_slot_maps_shell.sv \
                   $(FA_UNIT_DIR)/slot_maps/eo_fa_slot_maps_tb.sv

FA_EGRESS_RTL     := $(shell cat $(FA_UNIT_DIR)/egress/eo_fa_egress_unit.f)
FA_EGRESS_SOURCES := $(FA_EGRESS_RTL) $(FA_UNIT_DIR)/egress/eo_fa_egress_tb.sv
FA_EGRESS_WAIVERS := rtl/eo_lint.vlt $(FA_UNIT_DIR)/egress/eo_fa_egress_unit.vlt

FA_INGRESS_RTL     := rtl/eo_pkg.sv rtl/adapter/eo_fa_pkg.sv rtl/adapter/eo_fa_timer_if.sv \
                      rtl/adapter/eo_fa_config_if.sv rtl/adapter/eo_fa_take_if.sv \
                      rtl/adapter/eo_fa_event_if.sv rtl/adapter/eo_fa_map_row_if.sv \
                      rtl/eo_ram_1r1w.sv rtl/adapter/eo_fa_ingress.sv \
                      rtl/adapter/eo_fa_segmenter.sv rtl/adapter/eo_fa_ingress_checker.sv \
                      rtl/adapter/eo_fa_segmenter_checker.sv
FA_INGRESS_SOURCES := $(FA_INGRESS_RTL) $(FA_UNIT_DIR)/ingress/eo_fa_ingress_tb.sv
FA_INGRESS_WAIVERS := rtl/eo_lint.vlt rtl/adapter/eo_fa_lint.vlt \
                      $(FA_UNIT_DIR)/ingress/eo_fa_ingress_unit.vlt
FA_INGRESS_CASES   := $(FA_UNIT_DIR)/ingress/eo_fa_ingress_cases.py

FA_CSR_SOURCES := rtl/eo_pkg.sv rtl/adapter/eo_fa_pkg.sv rtl/adapter/eo_fa_csr_pkg.sv \
                  rtl/adapter/eo_fa_timer_if.sv rtl/adapter/eo_fa_rx_header_if.sv \
                  rtl/adapter/eo_fa_map_host_if.sv rtl/adapter/eo_fa_take_if.sv \
                  rtl/adapter/eo_fa_play_write_if.sv rtl/adapter/eo_fa_config_if.sv \
                  rtl/adapter/eo_fa_dpll_host_if.sv rtl/adapter/eo_fa_event_if.sv \
                  rtl/eo_ram_1r1w.sv rtl/eo_counters.sv rtl/adapter/eo_fa_csr_alarms.sv \
                  rtl/adapter/eo_fa_csr_decode.sv rtl/adapter/eo_fa_csr_channels.sv \
                  rtl/adapter/eo_fa_csr.sv rtl/adapter/eo_fa_csr_checker.sv \
                  $(FA_UNIT_DIR)/csr/tb_eo_fa_csr.sv

# ============================================================================
# Testbench builds
# ============================================================================
# Builds as NAME:TOP:SOURCES:FLAGS:PARAMETERS, with commas for spaces in the
# parameters. A build that fails writes a FAIL verdict into the log of every
# run that needs it, so the summary counts those runs as failed.

FA_UNIT_BUILDS := \
    receive_full:eo_fa_receive_tb:RECEIVE:TIMED:-GBEATS=8,-GSLOTS=1024 \
    receive_proof:eo_fa_receive_tb:RECEIVE:TIMED:-GBEATS=2,-GSLOTS=16 \
    slot_maps_full:eo_fa_slot_maps_tb:MAPS:TIMED:-GCHANNELS=64,-GSLOTS=1024,-GCONTROL=64 \
    slot_maps_proof:eo_fa_slot_maps_tb:MAPS:TIMED:-GCHANNELS=4,-GSLOTS=16,-GCONTROL=8 \
    egress_full:eo_fa_egress_tb:EGRESS:QUIET: \
    egress_proof:eo_fa_egress_tb:EGRESS:QUIET:-GCHANNELS=4,-GBEATS=2,-GSLOTS=16,-GBUFFER_WORDS=32,-GACTIVE=4 \
    ingress_full:eo_fa_ingress_tb:INGRESS:QUIET: \
    ingress_proof:eo_fa_ingress_tb:INGRESS:QUIET:$(FA_UNIT_PROOF) \
    csr_full:tb_eo_fa_csr:CSR:TIMED:$(FA_UNIT_FULL) \
    csr_proof:tb_eo_fa_csr:CSR:TIMED:$(FA_UNIT_PROOF)

# Runs as NAME:BUILD:CASE, where CASE names an ingress cycle file
FA_UNIT_RUNS := \
    receive_full:receive_full: \
    receive_proof:receive_proof: \
    slot_maps_full:slot_maps_full: \
    slot_maps_proof:slot_maps_proof: \
    egress_full:egress_full: \
    egress_proof:egress_proof: \
    ingress_full_1:ingress_full:full_1 \
    ingress_full_2:ingress_full:full_2 \
    ingress_proof_1:ingress_proof:proof_1 \
    ingress_proof_2:ingress_proof:proof_2 \
    ingress_proof_3:ingress_proof:proof_3 \
    ingress_load_2:ingress_proof:load_2 \
    csr_full:csr_full: \
    csr_proof:csr_proof:

FA_UNIT_LINTS := egress_lint ingress_lint

fa_unit_runs_of = $(foreach run,$(FA_UNIT_RUNS), \
                  $(if $(filter $(1),$(call fa_unit_field,$(run),2)), \
                  $(FA_UNIT_BUILD)/$(call fa_unit_field,$(run),1).log))

define fa_unit_build
$(FA_UNIT_BUILD)/tb_$(1)/Vtb: $$(FA_$(3)_SOURCES) $$(FA_$(3)_WAIVERS) \
    $(FA_UNIT_DIR)/unit.mk $(call coverage_stamp,$(FA_UNIT_BUILD)/tb_$(1))
	@mkdir -p $$(@D)
	verilator $$(FA_UNIT_$(4)_FLAGS) -Mdir $$(@D) --prefix Vtb -o Vtb --top-module $(2) \
	    $(subst $(fa_comma), ,$(5)) $$(FA_$(3)_WAIVERS) \
	    $$(FA_$(3)_SOURCES) > $$(@D)/build.log 2>&1 || $$(call fa_unit_build_failed,$(1))
	$$(verilator_compile) >> $$(@D)/build.log 2>&1 || $$(call fa_unit_build_failed,$(1))
	@touch $$@
endef

fa_unit_build_failed = { tail -n 30 $(@D)/build.log; \
    for log in $(call fa_unit_runs_of,$(1)); do \
        echo "FAIL $$(basename $$log .log): build error, see $(@D)/build.log" > $$log; \
    done; exit 1; }

$(foreach build,$(FA_UNIT_BUILDS),$(eval $(call fa_unit_build,$(call fa_unit_field,$(build),1),$(call \
    fa_unit_field,$(build),2),$(call fa_unit_field,$(build),3),$(call fa_unit_field,$(build),4),$(call \
    fa_unit_field,$(build),5))))

# ============================================================================
# Ingress cycle files
# ============================================================================
# The reference model writes each case's inputs and expected outputs. A load
# case adds a TX_OFFSET load with both planes off.

define fa_ingress_case
$(FA_UNIT_BUILD)/cases/$(1)_%.cyc: $(FA_INGRESS_CASES) dv/adapter/model/eo_fa_model.py
	@mkdir -p $$(@D)
	$(PYTHON) $(FA_INGRESS_CASES) --size $(2) --seed $$* $(3) --out $$@ > $$@.gen.log 2>&1 || \
	    { cat $$@.gen.log; rm -f $$@; exit 1; }
endef

$(eval $(call fa_ingress_case,full,full))
$(eval $(call fa_ingress_case,proof,proof))
$(eval $(call fa_ingress_case,load,proof,--load))

.PRECIOUS: $(FA_UNIT_BUILD)/cases/%.cyc

# ============================================================================
# Runs
# ============================================================================
# Each log closes with the run's verdict. A run passes when the testbench's
# last line is its PASS line and nothing printed an error, a failed
# assertion or a FAIL line. FA_UNIT_TIMEOUT limits the CPU time of a run, and
# a far longer wall-clock limit stays as a guard.

define fa_unit_run
$(FA_UNIT_BUILD)/$(1).log: $(FA_UNIT_BUILD)/tb_$(2)/Vtb $(if $(3),$(FA_UNIT_BUILD)/cases/$(3).cyc)
	@mkdir -p $$(@D)
	@seed=$$$$(( $$$$(echo $(1) | cksum | cut -d ' ' -f 1) % 1000000 + 1 )); \
	(ulimit -t $(FA_UNIT_TIMEOUT); exec timeout $(FA_UNIT_WALL_LIMIT) $$< \
	    $(if $(3),+cases=$(FA_UNIT_BUILD)/cases/$(3).cyc) +verilator+rand+reset+2 \
	    +verilator+seed+$$$$seed +verilator+quiet $$(call coverage_file,$$@)) > $$@.run 2>&1; \
	status=$$$$?; \
	sed -i '/^- .*: Verilog .finish/d' $$@.run; \
	if [ $$$$status -eq 124 ]; then \
	    verdict="FAIL $(1): timed out after $(FA_UNIT_WALL_LIMIT) s"; \
	elif [ $$$$status -eq 152 ] || [ $$$$status -eq 137 ]; then \
	    verdict="FAIL $(1): timed out after $(FA_UNIT_TIMEOUT) s of CPU time"; \
	elif grep -q '^%Error\|^%Fatal\|^%Warning\|Assertion failed' $$@.run; then \
	    verdict="FAIL $(1): simulator error or assertion"; \
	elif grep -q '^FAIL' $$@.run; then \
	    verdict="FAIL $(1): testbench reports $$$$(grep -m 1 '^FAIL' $$@.run)"; \
	elif [ $$$$status -ne 0 ]; then \
	    verdict="FAIL $(1): simulator exited with status $$$$status"; \
	elif tail -n 1 $$@.run | grep -q '^PASS'; then \
	    verdict="PASS $(1)"; \
	else \
	    verdict="FAIL $(1): no verdict from the testbench"; \
	fi; \
	echo "$$$$verdict" >> $$@.run; \
	mv $$@.run $$@
	@tail -n 1 $$@
endef

$(foreach run,$(FA_UNIT_RUNS),$(eval $(call fa_unit_run,$(call fa_unit_field,$(run),1),$(call \
    fa_unit_field,$(run),2),$(strip $(call fa_unit_field,$(run),3)))))

# ============================================================================
# Lint
# ============================================================================
# Verilator -Wall and slang on the egress and ingress units at production
# and proof size, every warning fatal. The ingress units are also linted
# alone, with their interfaces at the default sizes.

# fa_unit_lint NAME, COMMANDS: each quoted command is echoed into the log
# before it runs, and the first that fails ends the run
define fa_unit_lint
	@mkdir -p $(@D)
	@status=0; \
	for command in $(2); do \
	    echo "$$command"; \
	    eval "$$command" || { status=1; break; }; \
	done > $@.run 2>&1; \
	if [ $$status -eq 0 ]; then echo "PASS $(1)" >> $@.run; \
	else echo "FAIL $(1): lint warning or error" >> $@.run; fi; \
	mv $@.run $@
	@tail -n 1 $@
endef

FA_EGRESS_LINT = $(VERILATOR) --lint-only -Wall $(FA_EGRESS_WAIVERS) $(FA_EGRESS_RTL) \
                 --top-module eo_fa_egress_unit
FA_EGRESS_SLANG = $(SLANG) -q --top eo_fa_egress_unit

FA_INGRESS_LINT = $(VERILATOR) --lint-only -Wall $(FA_INGRESS_WAIVERS) $(FA_INGRESS_RTL)
FA_INGRESS_WRAPPER = $(FA_UNIT_DIR)/ingress/eo_fa_ingress_lint.sv
FA_INGRESS_SLANG = $(SLANG) -q --top eo_fa_ingress_lint $(FA_INGRESS_RTL) $(FA_INGRESS_WRAPPER)

FA_EGRESS_PROOF := -GCHANNELS=4 -GBEATS=2 -GSLOTS=16 -GBUFFER_WORDS=32

$(FA_UNIT_BUILD)/egress_lint.log: $(FA_EGRESS_RTL) $(FA_EGRESS_WAIVERS) $(FA_UNIT_DIR)/unit.mk
	$(call fa_unit_lint,egress_lint, \
	    "$(FA_EGRESS_LINT)" \
	    "$(FA_EGRESS_LINT) $(FA_EGRESS_PROOF)" \
	    "$(FA_EGRESS_SLANG) $(FA_EGRESS_RTL)" \
	    "$(FA_EGRESS_SLANG) -DSYNTHESIS $(FA_EGRESS_RTL)" \
	    "$(FA_EGRESS_SLANG) $(subst -G,-G ,$(FA_EGRESS_PROOF)) $(FA_EGRESS_RTL)")

$(FA_UNIT_BUILD)/ingress_lint.log: $(FA_INGRESS_RTL) $(FA_INGRESS_WRAPPER) $(FA_INGRESS_WAIVERS) \
    $(FA_UNIT_DIR)/unit.mk
	$(call fa_unit_lint,ingress_lint, \
	    "$(FA_INGRESS_LINT) --top-module eo_fa_ingress" \
	    "$(FA_INGRESS_LINT) --top-module eo_fa_segmenter" \
	    "$(FA_INGRESS_LINT) $(FA_INGRESS_WRAPPER) --top-module eo_fa_ingress_lint" \
	    "$(FA_INGRESS_LINT) $(FA_INGRESS_WRAPPER) --top-module eo_fa_ingress_lint \
	        $(subst $(fa_comma), ,$(FA_UNIT_PROOF))" \
	    "$(FA_INGRESS_SLANG)" \
	    "$(FA_INGRESS_SLANG) $(subst -G,-G ,$(subst $(fa_comma), ,$(FA_UNIT_PROOF)))")

# ============================================================================
# Summary
# ============================================================================
# Every run and lint counts once, and a run whose testbench could not be
# built counts as failed

FA_UNIT_LOGS := $(foreach run,$(FA_UNIT_RUNS),$(FA_UNIT_BUILD)/$(call fa_unit_field,$(run),1).log) \
                $(FA_UNIT_LINTS:%=$(FA_UNIT_BUILD)/%.log)

FA_UNIT_CASES := $(sort $(foreach run,$(FA_UNIT_RUNS),$(if $(call fa_unit_field,$(run),3), \
                 $(FA_UNIT_BUILD)/cases/$(call fa_unit_field,$(run),3).cyc)))

.PHONY: fa-unit-test fa-unit-logs fa-unit-cases fa-ingress-formal

fa-unit-logs: $(FA_UNIT_LOGS)

fa-unit-cases: $(FA_UNIT_CASES)

fa-unit-test:
	@mkdir -p $(FA_UNIT_BUILD)
	+@$(MAKE) --no-print-directory -k fa-unit-logs > $(FA_UNIT_BUILD)/make.log 2>&1; \
	passed=0; failed=0; \
	for log in $(FA_UNIT_LOGS); do \
	    verdict=$$(tail -n 1 $$log 2> /dev/null); \
	    case "$$verdict" in \
	        PASS*) passed=$$((passed + 1)); echo "$$verdict" ;; \
	        FAIL*) failed=$$((failed + 1)); echo "$$verdict" ;; \
	        *) failed=$$((failed + 1)); echo "FAIL $$(basename $$log .log): no verdict" ;; \
	    esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# ============================================================================
# Proof
# ============================================================================
# Bounded check of the ingress and segmenter checkers at proof size, outside
# fa-unit-test

fa-ingress-formal:
	@mkdir -p $(FA_UNIT_BUILD)
	sby -f -d $(FA_UNIT_BUILD)/ingress_formal $(FA_UNIT_DIR)/ingress/ingress.sby
