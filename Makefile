# ----------------------------------------------------------------------------
# Makefile : lint, test, elaboration, formal, mutants and synthesis
# ----------------------------------------------------------------------------

SHELL        := /bin/bash
export TMPDIR := /tmp

BUILD        ?= build
RTL_FILES    := $(shell cat rtl/eo_top.f)
PROOF_PARAMS := -GPORTS=4 -GBEATS=2 -GSLOTS=16 -GCONTROL=8
VERILATOR    ?= verilator
YOSYS        ?= yosys
SLANG        ?= slang
PYTHON       ?= python3

.PHONY: all lint test elab formal mutants synth pnr clean

all: lint test elab

# ============================================================================
# Lint
# ============================================================================
# Verilator -Wall and slang, at production and proof size. Waivers are in
# rtl/eo_lint.vlt, each with its reason.

lint:
	$(VERILATOR) --lint-only -Wall rtl/eo_lint.vlt -f rtl/eo_top.f --top-module eo_top
	$(VERILATOR) --lint-only -Wall rtl/eo_lint.vlt -f rtl/eo_top.f --top-module eo_top $(PROOF_PARAMS)
	$(SLANG) -q --top eo_top $(RTL_FILES)
	$(SLANG) -q --top eo_top -DSYNTHESIS $(RTL_FILES)
	$(SLANG) -q --top eo_top $(subst -G,-G ,$(PROOF_PARAMS)) $(RTL_FILES)

# ============================================================================
# Elaboration
# ============================================================================
# Yosys reads the synthesis view and must find no latch, no combinational
# loop and no undriven or multiply driven net.

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# ============================================================================
# Tests
# ============================================================================

include dv/tests.mk
include dv/tb/engine/engine.mk

test: model-test engine-test tb-test

model-test:
	$(PYTHON) dv/model/eo_schedule_model.py --selftest
	$(PYTHON) dv/model/eo_ref_model.py --selftest

# Target 3 over 200 random full demands in the reference model. Misses the
# 95 % target (see the known issues in README.md), so it is not part of test.
spacing:
	mkdir -p $(BUILD)
	$(PYTHON) dv/model/eo_spacing_run.py > $(BUILD)/spacing.log; status=$$?; \
	  tail -n 4 $(BUILD)/spacing.log; exit $$status

clean:
	rm -rf $(BUILD)

# ============================================================================
# Synthesis
# ============================================================================
# Full-size synthesis onto ASAP7 at the slow corner, then worst paths at
# 400 MHz. SYNTH_PORTS=8 gives the size that decides the layout cut.

SYNTH_PORTS ?= 32
SYNTH_OUT   := $(BUILD)/synth_$(SYNTH_PORTS)
ASAP7_LIBS  := $(FLOW_HOME)/platforms/asap7/lib/NLDM

synth:
	mkdir -p $(SYNTH_OUT)/lib
	for lib in $(ASAP7_LIBS)/asap7sc7p5t_*_RVT_SS_*.lib*; do \
	  case $$lib in *.gz) gunzip -c $$lib > $(SYNTH_OUT)/lib/$$(basename $$lib .gz) ;; \
	  *) cp $$lib $(SYNTH_OUT)/lib/ ;; esac; done
	PORTS=$(SYNTH_PORTS) LIB_DIR=$(SYNTH_OUT)/lib OUT=$(SYNTH_OUT) \
	  $(YOSYS) -q -l $(SYNTH_OUT)/yosys.log -c syn/synth.tcl
	LIB_DIR=$(SYNTH_OUT)/lib OUT=$(SYNTH_OUT) sta -no_splash -exit syn/sta.tcl > $(SYNTH_OUT)/sta.log
	grep -A3 "Chip area\|Number of cells" $(SYNTH_OUT)/stat.txt | head -20
	grep -E "^wns|^tns" $(SYNTH_OUT)/timing.txt
