#!/usr/bin/env bash
# Builds the pseudo-LRU testbench at each size and runs its tests; the last line is the pass/fail count
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/plru}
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

sizes=(4 16 32 48 64)
all_tests="victim_cycle last_touched"

# TESTS names runs as they are reported (n48_victim_cycle)
wanted() {
  [[ -z ${TESTS:-} || " $(echo $TESTS) " == *" $1 "* ]]
}

declare -A seen
pass=0
fail=0
for n in "${sizes[@]}"; do
  needed=0
  for t in $all_tests; do wanted "n${n}_$t" && needed=1; done
  [[ $needed -eq 1 ]] || continue
  obj=$build/n$n
  if ! verilator --binary --timing --assert -j 0 -Wno-fatal "${cover[@]}" -GN="$n" --top-module tb_plru \
    -Mdir "$obj" "$rtl_dir/ist_plru.sv" "$root/dv/unit/plru/tb_plru.sv" >"$build/build-n$n.log" 2>&1; then
    tail -n 20 "$build/build-n$n.log"
    echo "FAIL build n$n"
    fail=$((fail + 1))
    continue
  fi
  for t in $all_tests; do
    id=n${n}_$t
    wanted "$id" || continue
    seen[$id]=1
    log=$build/$id.log
    timeout 600 "$obj/Vtb_plru" +test="$t" +seed=1 +verilator+seed+1 $(cover_file "$build/$id.any.dat") >"$log" 2>&1
    rc=$?
    if [[ $rc -eq 0 ]] && grep -q "^PASS $t " "$log" && ! grep -q -e '%Error' -e 'Assertion failed' "$log"; then
      pass=$((pass + 1))
      echo "PASS $id"
    else
      fail=$((fail + 1))
      echo "FAIL $id (exit $rc, see $log)"
      grep -m 5 -E "ERROR|Assertion|%Error" "$log"
    fi
  done
done

for id in ${TESTS:-}; do
  if [[ -z ${seen[$id]:-} ]]; then
    echo "FAIL $id (no such run)"
    fail=$((fail + 1))
  fi
done

echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
