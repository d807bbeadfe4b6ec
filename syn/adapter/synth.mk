# ----------------------------------------------------------------------------
# synth.mk : adapter synthesis and timing at 400 MHz
# ----------------------------------------------------------------------------

.PHONY: fa-synth fa-synth-unit

BUILD           ?= build
YOSYS           ?= yosys
SLANG           ?= slang
PYTHON          ?= python3
STA             ?= sta

FA_SYNTH_OUT    := $(BUILD)/fa_synth
FA_SYNTH_LIB    := $(FA_SYNTH_OUT)/lib
FA_SYNTH_FILES  := rtl/adapter/eo_fa_top.f
FA_SYNTH_PARAMS ?=
FA_SYNTH_DEFINE := -DSYNTHESIS -DEO_ASAP7_MACROS

# Virtual memory of one Yosys run, in KiB
FA_SYNTH_MEMORY ?= 8388608

# ============================================================================
# Liberty files
# ============================================================================

$(FA_SYNTH_LIB)/unpacked:
	mkdir -p $(@D)
	for lib in $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_*.lib*; do \
	  name=$$(basename $$lib .gz); \
	  case $$lib in *.gz) gunzip -c $$lib > $(@D)/$$name.tmp ;; *) cp $$lib $(@D)/$$name.tmp ;; esac; \
	  mv $(@D)/$$name.tmp $(@D)/$$name; \
	done
	touch $@

# ============================================================================
# Synthesis and timing
# ============================================================================
# The whole top keeps its hierarchy, and the report gives the worst path
# inside each unit and between units. A unit alone (UNIT=name, any module
# of the top) sits in a generated wrapper that gives each signal of its
# interfaces a port, so every interface signal takes the pin budget.

# fa_synth_run TOP,OUT,SOURCES,PARAMS
define fa_synth_run
	ulimit -v $(FA_SYNTH_MEMORY); TOP=$(1) OUT=$(2) SOURCES=$(3) LIB_DIR=$(FA_SYNTH_LIB) \
	  PARAMS="$(4)" $(YOSYS) -q -l $(2)/yosys.log -c syn/adapter/synth.tcl
	TOP=$(1) OUT=$(2) LIB_DIR=$(FA_SYNTH_LIB) $(STA) -no_splash -exit syn/adapter/sta.tcl \
	  > $(2)/sta.log 2>&1 || { tail -n 20 $(2)/sta.log; exit 1; }
	@grep -E "Chip area|cells$$" $(2)/stat.txt | tail -n 2
	@sed -n '1,/^Startpoint/p' $(2)/timing.txt | sed '$$d'
	@grep -E "^(wns|tns)" $(2)/timing.txt
endef

fa-synth: $(FA_SYNTH_LIB)/unpacked
	mkdir -p $(FA_SYNTH_OUT)/eo_fa_top
	$(call fa_synth_run,eo_fa_top,$(FA_SYNTH_OUT)/eo_fa_top,$(FA_SYNTH_FILES),$(FA_SYNTH_PARAMS))

# A unit takes the parameters and interfaces of its first instance in the
# top, read from the slang AST, so FA_SYNTH_PARAMS reach it through the top. Sources of units not written yet are left
# out, so a unit runs before the whole top elaborates.
FA_UNIT_OUT = $(FA_SYNTH_OUT)/$(UNIT)

fa-synth-unit: $(FA_SYNTH_LIB)/unpacked
	@test -n "$(UNIT)" || { echo "fa-synth-unit needs UNIT=name"; exit 1; }
	mkdir -p $(FA_UNIT_OUT)
	$(SLANG) -q --top eo_fa_top $(FA_SYNTH_DEFINE) $(subst -G,-G ,$(FA_SYNTH_PARAMS)) \
	  --ignore-unknown-modules --ast-json $(FA_UNIT_OUT)/ast.json --ast-json-scope eo_fa_top \
	  $(wildcard $(shell cat $(FA_SYNTH_FILES)))
	$(PYTHON) syn/adapter/unit_wrapper.py $(FA_UNIT_OUT)/ast.json $(UNIT) \
	  $(FA_UNIT_OUT)/$(UNIT)_synth.sv
	printf "%s\n" $(wildcard $(shell cat $(FA_SYNTH_FILES))) $(FA_UNIT_OUT)/$(UNIT)_synth.sv \
	  > $(FA_UNIT_OUT)/sources.f
	$(call fa_synth_run,$(UNIT)_synth,$(FA_UNIT_OUT),$(FA_UNIT_OUT)/sources.f)
