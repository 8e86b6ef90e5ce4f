#!/usr/bin/env bash
# Build the walker pool testbench and run every test on its fixed seeds
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/walker}
mkdir -p "$build"

tests="random_sv39 random_sv48 nocache global merge errors fence fence_bcast fence_mix fence_storm watchdog full"

rtl="$rtl_dir/ist_cfg_native_pkg.sv $rtl_dir/ist_pkg.sv $rtl_dir/ist_walker_pkg.sv \
  $rtl_dir/ist_fifo.sv $rtl_dir/ist_rr_arb.sv $rtl_dir/ist_walker_pte.sv \
  $rtl_dir/ist_walker_req.sv $rtl_dir/ist_walker_step.sv $rtl_dir/ist_walker.sv"

passed=0
failed=0
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --build-jobs 2 -CFLAGS -O1 \
  --top-module tb_walker -Mdir "$build/obj" -o tb_walker \
  $rtl "$root/dv/unit/walker/tb_walker.sv" >"$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "BUILD FAILED"
  echo "0 passed, 1 failed"
  exit 1
fi

for t in $tests; do
  seeds="1 2"
  case $t in fence*) seeds="1 2 3 4" ;; esac
  for s in $seeds; do
    log=$build/${t}_${s}.log
    timeout 600 "$build/obj/tb_walker" +test=$t +seed=$s >"$log" 2>&1
    if grep -q "^PASS" "$log" && ! grep -qi "assert\|%Error" "$log"; then
      passed=$((passed + 1))
      echo "PASS $t seed $s"
    else
      failed=$((failed + 1))
      echo "FAIL $t seed $s (see $log)"
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
