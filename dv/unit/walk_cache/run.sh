#!/usr/bin/env bash
# Builds and runs the walk cache testbenches (native, and the G-stage caches of the full build);
# the last line is the pass/fail count
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/walk_cache}
mkdir -p "$build"

total_pass=0
total_fail=0
for bench in tb_walk_cache:native tb_walk_cache_g:full; do
  top=${bench%%:*}
  cfg=${bench##*:}
  sources=(
    "$rtl_dir/ist_cfg_${cfg}_pkg.sv"
    "$rtl_dir/ist_pkg.sv"
    "$rtl_dir/ist_ecc_syn.sv"
    "$rtl_dir/ist_ecc_enc.sv"
    "$rtl_dir/ist_ecc_dec.sv"
    "$rtl_dir/ist_plru.sv"
    "$rtl_dir/ist_walk_cache_g.sv"
    "$rtl_dir/ist_walk_cache_gpa.sv"
    "$rtl_dir/ist_walk_cache.sv"
    "$root/dv/unit/walk_cache/$top.sv"
  )
  obj=$build/obj-$top
  log=$build/sim-$top.log

  if ! verilator --binary --timing --assert -j 0 -Wno-fatal --top-module "$top" \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    -Mdir "$obj" "${sources[@]}" >"$build/build-$top.log" 2>&1; then
    tail -n 30 "$build/build-$top.log"
    echo "BUILD FAILED ($top)"
    total_fail=$((total_fail + 1))
    continue
  fi

  "$obj/V$top" 2>&1 | tee "$log"
  rc=${PIPESTATUS[0]}
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [[ -z $summary ]]; then
    echo "simulation ended without a result (exit $rc)"
    total_fail=$((total_fail + 1))
    continue
  fi
  passed=$(echo "$summary" | awk '{print $1}')
  failed=$(echo "$summary" | awk '{print $3}')
  if [[ $rc -ne 0 ]] || grep -q '%Error' "$log"; then
    echo "simulation reported an error (exit $rc)"
    failed=$((failed + 1))
  fi
  total_pass=$((total_pass + passed))
  total_fail=$((total_fail + failed))
done

echo "$total_pass passed, $total_fail failed"
[[ $total_fail -eq 0 ]]
