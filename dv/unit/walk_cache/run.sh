#!/usr/bin/env bash
# Builds and runs the ist_walk_cache unit testbench; the last line is the pass/fail count
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/walk_cache}
mkdir -p "$build"

sources=(
  "$rtl_dir/ist_cfg_native_pkg.sv"
  "$rtl_dir/ist_pkg.sv"
  "$rtl_dir/ist_ecc_syn.sv"
  "$rtl_dir/ist_ecc_enc.sv"
  "$rtl_dir/ist_ecc_dec.sv"
  "$rtl_dir/ist_plru.sv"
  "$rtl_dir/ist_walk_cache_g.sv"
  "$rtl_dir/ist_walk_cache_gpa.sv"
  "$rtl_dir/ist_walk_cache.sv"
  "$root/dv/unit/walk_cache/tb_walk_cache.sv"
)

if ! verilator --binary --timing --assert -j 0 -Wno-fatal --top-module tb_walk_cache \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -Mdir "$build/obj" "${sources[@]}" >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "BUILD FAILED"
  echo "0 passed, 1 failed"
  exit 1
fi

"$build/obj/Vtb_walk_cache" 2>&1 | tee "$build/sim.log"
rc=${PIPESTATUS[0]}
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log" | tail -n 1)
failed=$(echo "$summary" | awk '{print $3}')
passed=$(echo "$summary" | awk '{print $1}')
if [[ -z $summary ]]; then
  echo "simulation ended without a result (exit $rc)"
  echo "${passed:-0} passed, 1 failed"
  exit 1
fi
if [[ $rc -ne 0 ]] || grep -q '%Error' "$build/sim.log"; then
  echo "simulation reported an error (exit $rc)"
  echo "$passed passed, $((failed + 1)) failed"
  exit 1
fi
echo "$summary"
[[ $failed -eq 0 ]]
