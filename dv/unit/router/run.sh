#!/usr/bin/env bash
# Unit tests of ist_router: builds into build/router and runs every test on fixed seeds
set -u
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${BUILD_DIR:-$ROOT/build/router}
RTL=${RTL_DIR:-$ROOT/rtl}
mkdir -p "$BUILD"

# COVERAGE=1 instruments the build, and each run writes its own coverage data file
cover=()
if [[ ${COVERAGE:-0} == 1 ]]; then
  cover=(--coverage-line --coverage-user "$ROOT/dv/coverage.vlt")
  find "$BUILD" -name '*.dat' -delete
fi
cover_file() {
  if [[ ${COVERAGE:-0} == 1 ]]; then echo "+verilator+coverage+file+$1"; fi
}

SOURCES=(
  "$RTL/ist_pkg.sv"
  "$RTL/ist_ecc_syn.sv"
  "$RTL/ist_ecc_enc.sv"
  "$RTL/ist_ecc_dec.sv"
  "$RTL/ist_rr_arb.sv"
  "$RTL/ist_plru.sv"
  "$RTL/ist_router_alloc.sv"
  "$RTL/ist_router_giant.sv"
  "$RTL/ist_router_xbar.sv"
  "$RTL/ist_router.sv"
  "$ROOT/dv/unit/router/tb_router.sv"
)

passed=0
failed=0

# TESTS names runs as they are reported (full_random_seed1), and only the configurations
# that those runs need are built
declare -A seen
wanted() {
  [ -z "${TESTS:-}" ] || [[ " $(echo $TESTS) " == *" $1 "* ]]
}
needs() {
  [ -z "${TESTS:-}" ] || [[ " $(echo $TESTS) " == *" $1_"* ]]
}

# Build one configuration: name, ports, slices, giant entries
build() {
  local name=$1
  if verilator --binary --timing --assert -j 0 -O2 -Wno-fatal -Wno-lint -Wno-style "${cover[@]}" \
      --x-assign unique --x-initial unique \
      --top-module tb_router -GNP="$2" -GNS="$3" -GNG="$4" \
      --Mdir "$BUILD/$name" -o tb "${SOURCES[@]}" >"$BUILD/$name.build.log" 2>&1; then
    return 0
  fi
  echo "BUILD FAILED: $name, see $BUILD/$name.build.log"
  failed=$((failed + 1))
  return 1
}

# Run one test: configuration, test, seed, extra arguments
run() {
  local name=$1 test=$2 seed=$3
  shift 3
  local id="${name}_${test}_seed${seed}"
  wanted "$id" || return 0
  seen[$id]=1
  local log="$BUILD/${name}_${test}_${seed}.log"
  "$BUILD/$name/tb" +verilator+seed+"$seed" +verilator+rand+reset+2 +test="$test" "$@" \
    $(cover_file "${log%.log}.any.dat") >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS $test" "$log" && ! grep -q "Assertion failed\|%Error" "$log"; then
    passed=$((passed + 1))
    echo "PASS $id $(grep -h '^THROUGHPUT' "$log")"
  else
    failed=$((failed + 1))
    echo "FAIL $id (log $log)"
    grep -m 5 "ERROR\|Assertion\|%Error\|FAIL" "$log"
  fi
}

if needs full && build full 8 8 16; then
  for seed in 1 2 3; do run full random "$seed"; done
  run full random 4 +global
  for seed in 1 2; do run full giant "$seed"; done
  run full giant 3 +global
  run full throughput 1
  run full reset 1
fi

if needs small && build small 2 2 4; then
  for seed in 1 2; do run small random "$seed"; done
  run small giant 1
  run small reset 1
fi

# Giant-array stuck bits and retire list, with the testbench playing slices and ist_ras
build_giant() {
  local name=$1
  if verilator --binary --timing --assert -j 0 -O2 -Wno-fatal -Wno-lint -Wno-style "${cover[@]}" \
      --top-module tb_router_giant -GNG="$2" --Mdir "$BUILD/$name" -o tb \
      "$RTL/ist_pkg.sv" "$RTL/ist_ecc_syn.sv" "$RTL/ist_ecc_enc.sv" "$RTL/ist_ecc_dec.sv" \
      "$RTL/ist_plru.sv" "$RTL/ist_router_giant.sv" "$ROOT/dv/unit/router/tb_router_giant.sv" \
      >"$BUILD/$name.build.log" 2>&1; then
    return 0
  fi
  echo "BUILD FAILED: $name, see $BUILD/$name.build.log"
  failed=$((failed + 1))
  return 1
}

if needs giant16 && build_giant giant16 16; then
  run giant16 stuck 1
  run giant16 report_merge 1
fi

if needs giant4 && build_giant giant4 4; then
  run giant4 stuck 1
  run giant4 all_retired 1
  run giant4 report_merge 1
fi

for id in ${TESTS:-}; do
  if [ -z "${seen[$id]:-}" ]; then
    echo "FAIL $id (no such run)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
