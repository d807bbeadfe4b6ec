#!/bin/bash
# ----------------------------------------------------------------------------
# run_sched_smoke.sh : build and run the credit scheduler smoke test
# ----------------------------------------------------------------------------
# Usage: dv/smoke/run_sched_smoke.sh [full|proof]

set -euo pipefail
size=${1:-proof}
case $size in
  full)  params="-GPORTS=32 -GSLOTS=1024 -GCONTROL=64" ;;
  proof) params="-GPORTS=4 -GSLOTS=16 -GCONTROL=8" ;;
  *) echo "size must be full or proof" >&2; exit 2 ;;
esac

build=build/sched_smoke_$size
mkdir -p "$build"
sources="rtl/eo_pkg.sv rtl/eo_timer_if.sv rtl/eo_port_ctrl_if.sv rtl/eo_rx_hdr_if.sv
  rtl/eo_cal_sched_if.sv rtl/eo_ring_if.sv rtl/eo_grant_tx_if.sv rtl/eo_event_if.sv
  rtl/eo_ram_1r1w.sv rtl/eo_sched_input.sv rtl/eo_sched_wavefront.sv rtl/eo_sched_ring.sv
  rtl/eo_credit_scheduler.sv rtl/eo_credit_scheduler_checker.sv dv/smoke/eo_sched_smoke.sv"
verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --top-module eo_sched_smoke $params \
  -Mdir "$build" -j 2 $sources > "$build/build.log" 2>&1 || { tail -30 "$build/build.log"; exit 1; }
"$build/Veo_sched_smoke" +verilator+rand+reset+2 +verilator+seed+${SEED:-1} | tee "$build/run.log" | tail -20
grep -q '^PASS ' "$build/run.log"
