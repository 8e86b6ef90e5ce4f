#!/usr/bin/env bash
# Builds and runs the ist_mem unit testbench in both builds; the last line is the pass/fail count
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/mem}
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

# TESTS names tests, and each of them runs alone in each build that has it
runs=("")
[[ -n ${TESTS:-} ]] && read -r -a runs <<<"$TESTS"
declare -A ran
total_pass=0
total_fail=0
for cfg in native full; do
  sources=(
    "$rtl_dir/ist_cfg_${cfg}_pkg.sv"
    "$rtl_dir/ist_pkg.sv"
    "$rtl_dir/ist_fifo.sv"
    "$rtl_dir/ist_mem.sv"
    "$root/dv/unit/mem/tb_mem.sv"
  )
  obj=$build/obj-$cfg
  log=$build/sim-$cfg.log

  if ! verilator --binary --timing --assert -j 0 -Wno-fatal "${cover[@]}" --top-module tb_mem \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    -Mdir "$obj" "${sources[@]}" >"$build/build-$cfg.log" 2>&1; then
    tail -n 30 "$build/build-$cfg.log"
    echo "BUILD FAILED ($cfg)"
    total_fail=$((total_fail + 1))
    continue
  fi

  echo "== $cfg build"
  for t in "${runs[@]}"; do
    log=$build/sim-$cfg${t:+-$t}.log
    "$obj/Vtb_mem" ${t:++test=$t} $(cover_file "$build/sim${t:+-$t}.$cfg.dat") 2>&1 | tee "$log"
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
    [[ -n $t ]] && ran[$t]=$((${ran[$t]:-0} + passed + failed))
    total_pass=$((total_pass + passed))
    total_fail=$((total_fail + failed))
  done
done

# A named test that neither build has
for t in ${TESTS:-}; do
  if [[ ${ran[$t]:-0} -eq 0 ]]; then
    echo "FAIL $t (no such test)"
    total_fail=$((total_fail + 1))
  fi
done

echo "$total_pass passed, $total_fail failed"
[[ $total_fail -eq 0 ]]
