#!/usr/bin/env bash
# Builds and runs the ist_pmp unit testbench; the last line is the pass/fail count
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/pmp}
mkdir -p "$build"

# COVERAGE=1 instruments the build, and each run writes its own coverage data file
cover=()
if [[ ${COVERAGE:-0} == 1 ]]; then
  cover=(--coverage-line --coverage-user "$root/dv/coverage.vlt")
  find "$build" -name '*.dat' -delete
fi
cover_file() {
  if [[ ${COVERAGE:-0} == 1 ]]; then echo "+verilator+coverage+file+$1"; fi
}

sources=(
  "$rtl_dir/ist_cfg_native_pkg.sv"
  "$rtl_dir/ist_pkg.sv"
  "$rtl_dir/ist_pmp.sv"
  "$root/dv/unit/pmp/tb_pmp.sv"
)

if ! verilator --binary --timing --assert -j 0 -Wno-fatal "${cover[@]}" --top-module tb_pmp \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -Mdir "$build/obj" "${sources[@]}" >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "BUILD FAILED"
  echo "0 passed, 1 failed"
  exit 1
fi

# TESTS names tests, and each of them runs alone
runs=("")
[[ -n ${TESTS:-} ]] && read -r -a runs <<<"$TESTS"
total_pass=0
total_fail=0
for t in "${runs[@]}"; do
  log=$build/sim${t:+-$t}.log
  "$build/obj/Vtb_pmp" ${t:++test=$t} $(cover_file "$build/sim${t:+-$t}.native.dat") 2>&1 | tee "$log"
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
  if [[ -n $t && $passed -eq 0 && $failed -eq 0 ]]; then
    echo "FAIL $t (no such test)"
    failed=1
  fi
  total_pass=$((total_pass + passed))
  total_fail=$((total_fail + failed))
done

echo "$total_pass passed, $total_fail failed"
[[ $total_fail -eq 0 ]]
