# ----------------------------------------------------------------------------
# ram.mk : macro RAM wrapper testbench build and run
# ----------------------------------------------------------------------------

RAM_DIR     := dv/tb/ram
RAM_BUILD   := $(BUILD)/ram_tb
RAM_SOURCES := rtl/eo_ram_sp.sv dv/gls/fakeram7_256x256.v $(RAM_DIR)/eo_ram_tb.sv

# The macro branch of the wrapper is built with the macro's simulation model
RAM_FLAGS := $(VERILATOR_BUILD_FLAGS) --timescale 1ns/1ps --assert -Wall \
             --x-initial unique --x-assign unique -DEO_ASAP7_MACROS --top-module eo_ram_tb

.PHONY: ram-test

$(RAM_BUILD)/Veo_ram_tb: $(RAM_SOURCES) $(RAM_DIR)/ram.mk rtl/eo_lint.vlt $(call coverage_stamp,$(RAM_BUILD))
	@mkdir -p $(@D)
	verilator $(RAM_FLAGS) -Mdir $(@D) -o Veo_ram_tb rtl/eo_lint.vlt $(RAM_SOURCES) > $(@D)/build.log 2>&1 || \
	    { cat $(@D)/build.log; exit 1; }
	$(verilator_compile) >> $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

$(BUILD)/ram_results/ram.log: $(RAM_BUILD)/Veo_ram_tb $(RAM_DIR)/ram.mk
	@mkdir -p $(@D)
	$< +verilator+rand+reset+2 +verilator+quiet $(call coverage_file,$@) > $@ 2>&1 || true
	@tail -n 1 $@

# One run, so one count
ram-test: $(BUILD)/ram_results/ram.log
	@if grep -qx 'PASS ram' $< && ! grep -q '^FAIL\|^ERROR\|^%Error' $<; then echo "1 passed, 0 failed"; \
	else cat $<; echo "0 passed, 1 failed"; exit 1; fi
