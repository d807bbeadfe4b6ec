// ----------------------------------------------------------------------------
// eo_lint.vlt : Verilator lint waivers, each with its reason
// ----------------------------------------------------------------------------

`verilator_config

// Package constants serve every unit and every build size, and no single
// build uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/eo_pkg.sv"

// Receive headers, the scheduler row selects, best-effort resets, the
// best-effort enable, the grant lead and the credit settings feed the credit
// scheduler, which this build lacks
lint_off -rule UNUSEDSIGNAL -file "*rtl/eo_rx_hdr_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eo_cal_sched_if.sv" -match "*select*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eo_port_ctrl_if.sv" -match "*be_reset*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eo_port_ctrl_if.sv" -match "*be_enable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eo_port_ctrl_if.sv" -match "*grant_lead*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eo_top.sv" -match "*credit_init*"

// abort is an ordinary SystemVerilog name here and the C++ model mangles it
lint_off -rule SYMRSVDWORD -file "*rtl/eo_engine_host_if.sv" -match "*abort*"
