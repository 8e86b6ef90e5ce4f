#!/usr/bin/env bash
# Build the walker pool testbench for each build and run every test on its fixed seeds
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/walker}
mkdir -p "$build"

native_tests="random_sv39 random_sv48 nocache global merge errors fence fence_bcast fence_mix fence_storm answer_race bcast_region
  pmp_fair watchdog full"
full_tests="nested nested_nocache nested_global nested_errors nested_fence random_sv48 fence_mix"
# Six ports give 96 requester slots, so the table's pointers wrap at a count that is not a power of two
ports6_tests="random_sv39 merge fence_bcast full"
ad_tests="s_load_a s_store_ad s_store_d s_store_denied svade compare_fail amo_error no_atomics merge_load_store
  merge_store_load nested_store nested_load nested_write_protected nested_vs_svade g_only"

# Generated files are compiled one by one (no output groups), so a mutant build takes every
# object that its mutation leaves unchanged from ccache
passed=0
failed=0
for cfg in native full ports6; do
  pkg=$cfg
  params=""
  if [ $cfg = ports6 ]; then
    pkg=native
    params="-GNP=6"
  fi
  rtl="$rtl_dir/ist_cfg_${pkg}_pkg.sv $rtl_dir/ist_pkg.sv $rtl_dir/ist_walker_pkg.sv \
    $rtl_dir/ist_fifo.sv $rtl_dir/ist_rr_arb.sv $rtl_dir/ist_walker_pte.sv $rtl_dir/ist_walker_next.sv \
    $rtl_dir/ist_walker_req.sv $rtl_dir/ist_walker_step.sv $rtl_dir/ist_walker.sv"
  obj=$build/obj_$cfg
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --build-jobs 2 --output-groups 0 -CFLAGS -O1 \
    --top-module tb_walker $params -Mdir "$obj" -o tb_walker \
    $rtl "$root/dv/unit/walker/tb_walker.sv" >"$build/build_$cfg.log" 2>&1; then
    tail -20 "$build/build_$cfg.log"
    echo "BUILD FAILED ($cfg)"
    failed=$((failed + 1))
    continue
  fi

  case $cfg in
    native) tests=$native_tests ;;
    full) tests=$full_tests ;;
    *) tests=$ports6_tests ;;
  esac
  for t in $tests; do
    seeds="1 2"
    case $t in fence* | nested | nested_fence | answer_race) seeds="1 2 3 4" ;; esac
    if [ $cfg = ports6 ]; then seeds="1"; fi
    for s in $seeds; do
      log=$build/${cfg}_${t}_${s}.log
      timeout 600 "$obj/tb_walker" +test=$t +seed=$s >"$log" 2>&1
      if grep -q "^PASS" "$log" && ! grep -qi "assert\|%Error" "$log"; then
        passed=$((passed + 1))
        echo "PASS ${cfg}_${t}_seed$s"
      else
        failed=$((failed + 1))
        echo "FAIL ${cfg}_${t}_seed$s (see $log)"
      fi
    done
  done

  # Hardware A/D updating, directed; the native build checks that it stays Svade
  ad_obj=$build/obj_ad_$cfg
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --build-jobs 2 --output-groups 0 -CFLAGS -O1 \
    --top-module tb_walker_ad -Mdir "$ad_obj" -o tb_walker_ad \
    $rtl "$root/dv/unit/walker/tb_walker_ad.sv" >"$build/build_ad_$cfg.log" 2>&1; then
    tail -20 "$build/build_ad_$cfg.log"
    echo "BUILD FAILED (A/D, $cfg)"
    failed=$((failed + 1))
    continue
  fi
  if [ $cfg = native ]; then tests=svade; else tests=$ad_tests; fi
  for t in $tests; do
    for s in 1 2; do
      log=$build/${cfg}_ad_${t}_${s}.log
      timeout 120 "$ad_obj/tb_walker_ad" +test=$t +seed=$s >"$log" 2>&1
      if grep -q "^PASS" "$log" && ! grep -qi "assert\|%Error" "$log"; then
        passed=$((passed + 1))
        echo "PASS ${cfg}_ad_${t}_seed$s"
      else
        failed=$((failed + 1))
        echo "FAIL ${cfg}_ad_${t}_seed$s (see $log)"
      fi
    done
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
