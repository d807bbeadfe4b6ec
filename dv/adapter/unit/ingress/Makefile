# ----------------------------------------------------------------------------
# Makefile : ingress and segmenter unit lint and smoke test
# ----------------------------------------------------------------------------
# Run from the repository root: make -f dv/adapter/unit/ingress/Makefile

VERILATOR    ?= verilator
SLANG        ?= slang
PYTHON       ?= python3
BUILD        ?= build/ingress
UNIT_DIR     := dv/adapter/unit/ingress
PROOF_PARAMS := -GCHANNELS=4 -GBEATS=2 -GSLOTS=16 -GCONTROL=8 -GBUFFER_WORDS=32
WAIVERS      := rtl/eo_lint.vlt rtl/adapter/eo_fa_lint.vlt

RTL_FILES := rtl/eo_pkg.sv rtl/adapter/eo_fa_pkg.sv rtl/adapter/eo_fa_timer_if.sv \
    rtl/adapter/eo_fa_config_if.sv rtl/adapter/eo_fa_take_if.sv rtl/adapter/eo_fa_event_if.sv \
    rtl/adapter/eo_fa_map_row_if.sv rtl/eo_ram_1r1w.sv rtl/adapter/eo_fa_ingress.sv \
    rtl/adapter/eo_fa_segmenter.sv rtl/adapter/eo_fa_ingress_checker.sv \
    rtl/adapter/eo_fa_segmenter_checker.sv
TB_FLAGS  := --binary --timing -Wno-fatal -Wno-lint -Wno-style --assert -j 2

.PHONY: all lint test
all: lint test

# Each unit alone at production size, and both through the sized wrapper at
# either size, because a top-level interface port takes the default sizes
lint:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) $(RTL_FILES) --top-module eo_fa_ingress
	$(VERILATOR) --lint-only -Wall $(WAIVERS) $(RTL_FILES) --top-module eo_fa_segmenter
	$(VERILATOR) --lint-only -Wall $(WAIVERS) $(RTL_FILES) $(UNIT_DIR)/eo_fa_ingress_lint.sv \
	    --top-module eo_fa_ingress_lint
	$(VERILATOR) --lint-only -Wall $(WAIVERS) $(RTL_FILES) $(UNIT_DIR)/eo_fa_ingress_lint.sv \
	    --top-module eo_fa_ingress_lint $(PROOF_PARAMS)
	$(SLANG) -q --top eo_fa_ingress_lint $(RTL_FILES) $(UNIT_DIR)/eo_fa_ingress_lint.sv
	$(SLANG) -q --top eo_fa_ingress_lint $(subst -G,-G ,$(PROOF_PARAMS)) $(RTL_FILES) \
	    $(UNIT_DIR)/eo_fa_ingress_lint.sv

$(BUILD)/full/tb: $(RTL_FILES) $(UNIT_DIR)/eo_fa_ingress_tb.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(TB_FLAGS) --Mdir $(BUILD)/full -o tb $(RTL_FILES) \
	    $(UNIT_DIR)/eo_fa_ingress_tb.sv --top-module eo_fa_ingress_tb

$(BUILD)/proof/tb: $(RTL_FILES) $(UNIT_DIR)/eo_fa_ingress_tb.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(TB_FLAGS) --Mdir $(BUILD)/proof -o tb $(PROOF_PARAMS) $(RTL_FILES) \
	    $(UNIT_DIR)/eo_fa_ingress_tb.sv --top-module eo_fa_ingress_tb

$(BUILD)/%.cyc: $(UNIT_DIR)/eo_fa_ingress_cases.py dv/adapter/model/eo_fa_model.py
	@mkdir -p $(@D)
	$(PYTHON) $(UNIT_DIR)/eo_fa_ingress_cases.py --size $(word 1,$(subst _, ,$*)) \
	    --seed $(word 2,$(subst _, ,$*)) --out $@

test: $(BUILD)/full/tb $(BUILD)/proof/tb $(BUILD)/full_1.cyc $(BUILD)/full_2.cyc \
    $(BUILD)/proof_1.cyc $(BUILD)/proof_2.cyc $(BUILD)/proof_3.cyc
	$(BUILD)/full/tb +cases=$(BUILD)/full_1.cyc
	$(BUILD)/full/tb +cases=$(BUILD)/full_2.cyc
	$(BUILD)/proof/tb +cases=$(BUILD)/proof_1.cyc
	$(BUILD)/proof/tb +cases=$(BUILD)/proof_2.cyc
	$(BUILD)/proof/tb +cases=$(BUILD)/proof_3.cyc

# A TX_OFFSET load with both planes off. The model announces only the slots
# whose cells are sent, while the units have already announced the slots
# that the load then abandons, so this run reports those announces.
$(BUILD)/load_%.cyc: $(UNIT_DIR)/eo_fa_ingress_cases.py dv/adapter/model/eo_fa_model.py
	@mkdir -p $(@D)
	$(PYTHON) $(UNIT_DIR)/eo_fa_ingress_cases.py --size proof --seed $* --load --out $@

.PHONY: test-load
test-load: $(BUILD)/proof/tb $(BUILD)/load_2.cyc
	$(BUILD)/proof/tb +cases=$(BUILD)/load_2.cyc

# Bounded check of the checkers' proof forms at proof size
.PHONY: formal
formal:
	@mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f -d $(BUILD)/formal $(UNIT_DIR)/ingress.sby
