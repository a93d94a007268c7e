#!/usr/bin/env bash
# Lint, build and run the csd_gmatch unit testbench; run from the repository root.
# With the argument full, only the budget case runs, on the full-size build.
set -u

mode=${1:-test}
seeds=${GMATCH_SEEDS:-"1 2 3 4"}
rtl="rtl/csd_pkg.sv rtl/csd_gmatch_pkg.sv rtl/csd_fifo.sv rtl/csd_ram_sp.sv
     rtl/csd_gmatch_cell.sv rtl/csd_gmatch_array.sv rtl/csd_gmatch_fetch.sv rtl/csd_gmatch_result.sv
     rtl/csd_gmatch.sv"
chk="rtl/csd_fifo_chk.sv rtl/csd_gmatch_chk.sv"
tb=dv/unit/csd_gmatch/tb_csd_gmatch.sv
waivers=dv/unit/csd_gmatch/lint.vlt
chk_waivers=dv/unit/csd_gmatch/lint_chk.vlt
status=0

if [ "$mode" = full ]; then
  build=build/gmatch/full
  define=""
  plusargs="+budget_only=1"
  seeds=1
  name=test-gmatch-full
else
  build=build/gmatch
  define=-DCSD_CFG_TEST
  plusargs=""
  name=test-gmatch
fi
mkdir -p "$build"

step() {
  local step_name=$1
  shift
  if "$@" > "$build/$step_name.log" 2>&1; then
    echo "ok   $step_name"
  else
    echo "FAIL $step_name (see $build/$step_name.log)"
    tail -n 20 "$build/$step_name.log"
    status=1
  fi
}

# Lint of the unit in every build size, then with its checkers bound
if [ "$mode" != full ]; then
  for size in test full layout; do
    case $size in
      test) size_define=-DCSD_CFG_TEST ;;
      full) size_define="" ;;
      layout) size_define=-DCSD_CFG_LAYOUT ;;
    esac
    step "lint-$size" verilator --lint-only -Wall $size_define $waivers $rtl --top-module csd_gmatch
    step "lint-chk-$size" verilator --lint-only -Wall $size_define $waivers $chk_waivers $rtl $chk \
      --top-module csd_gmatch
    step "slang-$size" slang -Werror $size_define $rtl $chk --top csd_gmatch
  done
  step verible-lint verible-verilog-lint --rules=-parameter-name-style \
    rtl/csd_gmatch*.sv dv/unit/csd_gmatch/tb_csd_gmatch.sv
fi

# Simulation, never from an older binary
rm -f "$build/obj/Vtb_csd_gmatch"
step build verilator --binary --timing --timescale 1ns/1ps -j 2 $define --assert \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  -CFLAGS -O1 --top-module tb_csd_gmatch -Mdir "$build/obj" $waivers $rtl $chk $tb

if [ -x "$build/obj/Vtb_csd_gmatch" ]; then
  for seed in $seeds; do
    log="$build/seed$seed.log"
    "$build/obj/Vtb_csd_gmatch" +seed="$seed" +verilator+rand+reset+2 $plusargs > "$log" 2>&1
    rc=$?
    grep -E "^budget:|^coverage:" "$log" | sed "s/^/seed $seed /"
    if [ $rc -eq 0 ] && tail -n 5 "$log" | grep -q "^tb result: PASS"; then
      echo "ok   seed $seed"
    else
      echo "FAIL seed $seed (see $log)"
      grep -E "ERROR|Error|Assertion" "$log" | head -n 10
      status=1
    fi
  done
else
  status=1
fi

if [ $status -eq 0 ]; then
  echo "PASS $name"
else
  echo "FAIL $name"
fi
exit $status
