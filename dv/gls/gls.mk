# ----------------------------------------------------------------------------
# gls.mk : gate-level runs of the proof-size netlist
# ----------------------------------------------------------------------------

# ============================================================================
# Settings
# ============================================================================

GLS_BUILD    := $(BUILD)/gls
GLS_SYNTH    := $(BUILD)/synth_proof
GLS_NETLIST  := $(GLS_SYNTH)/eo_top_netlist.v
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    := $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(wildcard $(GLS_CELL_DIR)/empty.v)
GLS_MACROS   := dv/gls/fakeram7_256x256.v dv/gls/fakeregfile_32x46.v \
                dv/gls/fakeregfile_128x64.v
GLS_FLOPS    := dv/gls/asap7_flops.v
GLS_CASES    := $(CASES_PROOF)
GLS_SEEDS    := 1 2 3 4 5
GLS_RESETS   := 1 8
GLS_PORTS    := $(patsubst -GPORTS=%,%,$(filter -GPORTS=%,$(PROOF_PARAMS)))

GLS_CASE_LOGS  := $(foreach seed,$(GLS_SEEDS),$(GLS_CASES:%=$(GLS_BUILD)/results/seed$(seed)/%.log))
GLS_MACRO_LOGS := $(GLS_CASES:%=$(GLS_BUILD)/macro_results/%.log)
GLS_RESET_LOGS := $(GLS_RESETS:%=$(GLS_BUILD)/reset/reset_%.log)
GLS_LOGS       := $(GLS_MACRO_LOGS) $(GLS_CASE_LOGS) $(GLS_RESET_LOGS) \
                  $(GLS_BUILD)/reset/no_reset.log

# Verilator takes the flops of dv/gls in place of the PDK's sequential
# models (see that file). The other cell models carry specify blocks, which
# only warn.
GLS_VERILATOR_CELLS := $(foreach file,$(GLS_CELLS),$(if $(findstring _SEQ_RVT_,$(file)),,$(file))) \
                       $(GLS_FLOPS)
GLS_VERILATOR_FLAGS := $(VERILATOR_BUILD_FLAGS) --timescale 1ps/1ps --assert \
                       -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
                       --x-initial unique --x-assign unique \
                       --top-module eo_tb_top -I$(TB_DIR) -DEO_GATE_LEVEL

.PHONY: gls gls-netlist gls-tools

# A missing PDK model directory or simulator stops the run
gls-tools:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -n "$(filter %empty.v,$(GLS_CELLS))" && test -n "$(wildcard $(GLS_CELL_DIR)/*SEQ_RVT*.v)" || \
	    { echo "no ASAP7 cell models in $(GLS_CELL_DIR)"; exit 1; }
	@command -v iverilog > /dev/null && command -v vvp > /dev/null || \
	    { echo "Icarus Verilog is not on PATH"; exit 1; }

# ============================================================================
# Netlist
# ============================================================================
# The proof-size element, built by the synthesis script with the proof
# parameters. A script without PARAMS would build the full-size element for
# hours, so the run stops first.

$(GLS_NETLIST): syn/synth.tcl rtl/eo_top.f $(RTL_FILES) | gls-tools
	@grep -q 'env(PARAMS)' syn/synth.tcl || \
	    { echo "syn/synth.tcl takes no PARAMS, so it cannot build the proof-size netlist"; exit 1; }
	mkdir -p $(GLS_SYNTH)/lib
	for lib in $(ASAP7_LIBS)/asap7sc7p5t_*_RVT_SS_*.lib*; do \
	  case $$lib in *.gz) gunzip -c $$lib > $(GLS_SYNTH)/lib/$$(basename $$lib .gz) ;; \
	  *) cp $$lib $(GLS_SYNTH)/lib/ ;; esac; done
	rm -f $@
	PORTS=$(GLS_PORTS) PARAMS="$(filter-out -GPORTS=%,$(PROOF_PARAMS))" \
	  LIB_DIR=$(GLS_SYNTH)/lib OUT=$(GLS_SYNTH) \
	  $(YOSYS) -q -l $(GLS_SYNTH)/yosys.log -c syn/synth.tcl
	@grep -q "output \[$$(($(GLS_PORTS) - 1)):0\] tx_valid;" $@ || \
	    { echo "$@ is not the $(GLS_PORTS)-port element"; rm -f $@; exit 1; }

gls-netlist: $(GLS_NETLIST)

# ============================================================================
# Top-level cases on the RTL with macros
# ============================================================================
# The RTL runs never take the macro branch of the RAM wrappers. Here the RTL
# is built with EO_ASAP7_MACROS and the macro models, with every bound
# checker, so a wrapper or model fault is told apart from a netlist fault.

$(GLS_BUILD)/tb_macros/Veo_tb_top: $(TB_RTL_LIST) $(TB_RTL_FILES) $(GLS_MACROS) $(TB_SOURCES) \
    $(TB_INCLUDES) $(TB_WAIVERS) $(TB_DPI) $(TB_REGS_H)
	@mkdir -p $(@D)
	verilator $(TB_VERILATOR_FLAGS) $(TB_PARAMS_proof) -DEO_ASAP7_MACROS \
	    -Mdir $(@D) -o Veo_tb_top -CFLAGS -I$(abspath $(dir $(TB_REGS_H))) \
	    $(TB_WAIVERS) -f $(TB_RTL_LIST) $(GLS_MACROS) $(TB_SOURCES) $(TB_DPI)
	$(verilator_compile)

$(GLS_BUILD)/macro_results/%.log: $(GLS_BUILD)/tb_macros/Veo_tb_top build/cases/proof/%.stim
	$(call tb_run,proof)

# ============================================================================
# Top-level cases on the netlist
# ============================================================================
# The netlist takes the place of the RTL in the proof-size testbench, and the
# bound checkers of the RTL are left out. The C++ is compiled without
# optimization, because the cases are short and gcc otherwise spends most of
# half an hour on the cell-level code.

$(GLS_BUILD)/tb/Veo_tb_top: $(GLS_NETLIST) $(GLS_MACROS) $(GLS_FLOPS) $(TB_SOURCES) $(TB_INCLUDES) \
    $(TB_DPI) $(TB_REGS_H) | gls-tools
	@mkdir -p $(@D)
	verilator $(GLS_VERILATOR_FLAGS) $(TB_PARAMS_proof) -Mdir $(@D) -o Veo_tb_top \
	    -CFLAGS -I$(abspath $(dir $(TB_REGS_H))) \
	    $(GLS_VERILATOR_CELLS) $(GLS_MACROS) $(GLS_NETLIST) $(TB_SOURCES) $(TB_DPI)
	+$(MAKE) --no-print-directory -C $(@D) -f Veo_tb_top.mk OPT_FAST=-O0

# Every case runs from several random starting states of the flops and
# macros, one seed each
define gls_seed_runs
$(GLS_BUILD)/results/seed$(1)/%.log: TB_SEED = $(1)
$(GLS_BUILD)/results/seed$(1)/%.log: $(GLS_BUILD)/tb/Veo_tb_top build/cases/proof/%.stim
	$$(call tb_run,proof)
endef

$(foreach seed,$(GLS_SEEDS),$(eval $(call gls_seed_runs,$(seed))))

# ============================================================================
# Reset from unknown state
# ============================================================================
# Icarus starts every flop and RAM word at X. A run without any reset must
# end in FAIL, which shows that the check sees unknown outputs.

$(GLS_BUILD)/reset/eo_gls_reset.vvp: $(GLS_NETLIST) $(GLS_MACROS) dv/gls/eo_gls_reset_tb.sv \
    | gls-tools
	@mkdir -p $(@D)
	iverilog -g2012 -o $@ -s eo_gls_reset_tb -P eo_gls_reset_tb.PORTS=$(GLS_PORTS) \
	    $(GLS_CELLS) $(GLS_MACROS) $(GLS_NETLIST) dv/gls/eo_gls_reset_tb.sv \
	    > $(@D)/iverilog.log 2>&1 || { cat $(@D)/iverilog.log; exit 1; }

$(GLS_BUILD)/reset/reset_%.log: $(GLS_BUILD)/reset/eo_gls_reset.vvp
	@(ulimit -t $(TB_TIMEOUT); vvp -n $< +reset_cycles=$*) > $@.run 2>&1; \
	tail -n 1 $@.run | grep -Eq '^(PASS|FAIL) ' || \
	    echo "FAIL reset $*: simulator exited without a verdict" >> $@.run; \
	mv $@.run $@
	@tail -n 1 $@ | sed "s/^/gls: /"

$(GLS_BUILD)/reset/no_reset.log: $(GLS_BUILD)/reset/eo_gls_reset.vvp
	@(ulimit -t $(TB_TIMEOUT); vvp -n $< +reset_cycles=0) > $@.run 2>&1; \
	if tail -n 1 $@.run | grep -q '^FAIL reset 0: outputs unknown'; then \
	    echo "PASS no_reset: unknown control outputs seen without a reset" >> $@.run; \
	else echo "FAIL no_reset: the check saw no unknown output without a reset" >> $@.run; fi; \
	mv $@.run $@
	@tail -n 1 $@ | sed "s/^/gls: /"

# ============================================================================
# Summary
# ============================================================================

gls: $(GLS_LOGS)
	@$(call count_verdicts,$(GLS_LOGS))
