#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# eo_fa_dpll_smoke.sh : build and run the clock recovery smoke test
# ----------------------------------------------------------------------------
# Usage: eo_fa_dpll_smoke.sh BUILD_DIR [SEEDS]. Runs from the repository root.

set -euo pipefail

build=${1:?build folder}
seeds=${2:-4}
here=dv/adapter/unit/dpll
files="rtl/eo_pkg.sv rtl/adapter/eo_fa_pkg.sv rtl/adapter/eo_fa_timer_if.sv
    rtl/adapter/eo_fa_sample_if.sv rtl/adapter/eo_fa_nco_if.sv rtl/adapter/eo_fa_config_if.sv
    rtl/adapter/eo_fa_dpll_host_if.sv rtl/eo_ram_1r1w.sv rtl/adapter/eo_fa_dpll_nco.sv
    rtl/adapter/eo_fa_dpll_pipeline.sv rtl/adapter/eo_fa_dpll_holdover.sv
    rtl/adapter/eo_fa_dpll.sv rtl/adapter/eo_fa_dpll_checker.sv $here/eo_fa_dpll_tb.sv"

# Proof size, then production size
status=0
for size in "4 16" "64 1024"; do
    set -- $size
    obj=$build/dpll_smoke_$1
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
        --top-module eo_fa_dpll_tb -GCHANNELS=$1 -GSLOTS=$2 -Mdir $obj -o sim $files > $obj.log 2>&1 ||
        { cat $obj.log; exit 1; }
    for seed in $(seq 1 "$seeds"); do
        run=$obj/seed$seed
        python3 $here/eo_fa_dpll_smoke.py generate --dir $run --seed $seed --channels $1 \
            --slots $2 --cycles 30000 > /dev/null
        $obj/sim +dir=$run > $run/sim.log
        if grep -q "Assertion failed\|%Error" $run/sim.log; then
            grep "Assertion failed\|%Error" $run/sim.log | head
            status=1
        fi
        echo -n "channels $1 seed $seed: "
        python3 $here/eo_fa_dpll_smoke.py check --dir $run | tail -2 | tr '\n' ' '
        echo
        python3 $here/eo_fa_dpll_smoke.py check --dir $run > /dev/null || status=1
    done
done
exit $status
