#!/usr/bin/env bash
# Build the walker pool testbench for each build and run every test on its fixed seeds
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/walker}
mkdir -p "$build"

native_tests="random_sv39 random_sv48 nocache global merge errors fence fence_bcast fence_mix fence_storm watchdog full"
full_tests="nested nested_nocache nested_global nested_errors nested_fence random_sv48 fence_mix"

passed=0
failed=0
for cfg in native full; do
  rtl="$rtl_dir/ist_cfg_${cfg}_pkg.sv $rtl_dir/ist_pkg.sv $rtl_dir/ist_walker_pkg.sv \
    $rtl_dir/ist_fifo.sv $rtl_dir/ist_rr_arb.sv $rtl_dir/ist_walker_pte.sv $rtl_dir/ist_walker_next.sv \
    $rtl_dir/ist_walker_req.sv $rtl_dir/ist_walker_step.sv $rtl_dir/ist_walker.sv"
  obj=$build/obj_$cfg
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --build-jobs 2 -CFLAGS -O1 \
    --top-module tb_walker -Mdir "$obj" -o tb_walker \
    $rtl "$root/dv/unit/walker/tb_walker.sv" >"$build/build_$cfg.log" 2>&1; then
    tail -20 "$build/build_$cfg.log"
    echo "BUILD FAILED ($cfg)"
    failed=$((failed + 1))
    continue
  fi

  if [ $cfg = native ]; then tests=$native_tests; else tests=$full_tests; fi
  for t in $tests; do
    seeds="1 2"
    case $t in fence* | nested | nested_fence) seeds="1 2 3 4" ;; esac
    for s in $seeds; do
      log=$build/${cfg}_${t}_${s}.log
      timeout 600 "$obj/tb_walker" +test=$t +seed=$s >"$log" 2>&1
      if grep -q "^PASS" "$log" && ! grep -qi "assert\|%Error" "$log"; then
        passed=$((passed + 1))
        echo "PASS $cfg $t seed $s"
      else
        failed=$((failed + 1))
        echo "FAIL $cfg $t seed $s (see $log)"
      fi
    done
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
