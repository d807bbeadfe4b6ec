# ----------------------------------------------------------------------------
# timing.mk : timer, link receive and slot map unit testbenches
# ----------------------------------------------------------------------------

FA_UNIT_BUILD := $(BUILD)/fa_unit
FA_UNIT_DIR   := dv/adapter/unit
FA_UNIT_VLT   := rtl/eo_lint.vlt rtl/adapter/eo_fa_lint.vlt
FA_UNIT_FLAGS := $(VERILATOR_BUILD_FLAGS) --timescale 1ns/1ps --assert -Wno-fatal \
                 --x-initial unique --x-assign unique

FA_RECEIVE_SOURCES := rtl/eo_pkg.sv rtl/adapter/eo_fa_pkg.sv rtl/adapter/eo_fa_timer_if.sv \
                      rtl/adapter/eo_fa_rx_header_if.sv rtl/adapter/eo_fa_cell_if.sv \
                      rtl/adapter/eo_fa_config_if.sv rtl/adapter/eo_fa_event_if.sv \
                      rtl/eo_ram_1r1w.sv rtl/adapter/eo_fa_timer.sv rtl/adapter/eo_fa_link_rx.sv \
                      rtl/adapter/eo_fa_timer_checker.sv rtl/adapter/eo_fa_link_rx_checker.sv \
                      $(FA_UNIT_DIR)/link_rx/eo_fa_receive_tb.sv
FA_MAPS_SOURCES    := rtl/eo_pkg.sv rtl/adapter/eo_fa_pkg.sv rtl/adapter/eo_fa_timer_if.sv \
                      rtl/adapter/eo_fa_map_host_if.sv rtl/adapter/eo_fa_map_row_if.sv \
                      rtl/eo_ram_sp.sv rtl/adapter/eo_fa_slot_maps.sv \
                      rtl/adapter/eo_fa_slot_maps_checker.sv \
                      $(FA_UNIT_DIR)/slot_maps/eo_fa_slot_maps_shell.sv \
                      $(FA_UNIT_DIR)/slot_maps/eo_fa_slot_maps_tb.sv

# name, top, sources, parameters
FA_UNIT_RUNS := receive_full:eo_fa_receive_tb:FA_RECEIVE_SOURCES:-GBEATS=8,-GSLOTS=1024 \
                receive_proof:eo_fa_receive_tb:FA_RECEIVE_SOURCES:-GBEATS=2,-GSLOTS=16 \
                slot_maps_full:eo_fa_slot_maps_tb:FA_MAPS_SOURCES:-GCHANNELS=64,-GSLOTS=1024,-GCONTROL=64 \
                slot_maps_proof:eo_fa_slot_maps_tb:FA_MAPS_SOURCES:-GCHANNELS=4,-GSLOTS=16,-GCONTROL=8

fa_unit_field = $(word $(2),$(subst :, ,$(1)))

.PHONY: fa-timing-test

define fa_unit_rules
$(FA_UNIT_BUILD)/$(call fa_unit_field,$(1),1)/Vtb: $$($(call fa_unit_field,$(1),3)) $(FA_UNIT_VLT) \
        $(FA_UNIT_DIR)/timing.mk
	@mkdir -p $$(@D)
	verilator $(FA_UNIT_FLAGS) -Mdir $$(@D) --prefix Vtb -o Vtb $(FA_UNIT_VLT) $$($(call fa_unit_field,$(1),3)) \
	    --top-module $(call fa_unit_field,$(1),2) $(subst $(comma), ,$(call fa_unit_field,$(1),4)) \
	    > $$(@D)/build.log 2>&1 || { cat $$(@D)/build.log; exit 1; }
	$$(verilator_compile) >> $$(@D)/build.log 2>&1 || { cat $$(@D)/build.log; exit 1; }

$(FA_UNIT_BUILD)/$(call fa_unit_field,$(1),1)/run.log: $(FA_UNIT_BUILD)/$(call fa_unit_field,$(1),1)/Vtb
	$$< +verilator+rand+reset+2 +verilator+quiet > $$@ 2>&1 || true
endef

comma := ,
$(foreach run,$(FA_UNIT_RUNS),$(eval $(call fa_unit_rules,$(run))))

FA_UNIT_LOGS := $(foreach run,$(FA_UNIT_RUNS),$(FA_UNIT_BUILD)/$(call fa_unit_field,$(run),1)/run.log)

# A run passes when its last line is its PASS verdict and no assertion fired
fa-timing-test: $(FA_UNIT_LOGS)
	@status=0; for log in $^; do \
	    if grep -q '^PASS ' $$log && ! grep -q 'Assertion failed\|^%Error\|^FAIL' $$log; then \
	        echo "PASS $$log"; else echo "FAIL $$log"; tail -n 20 $$log; status=1; fi; \
	done; exit $$status
