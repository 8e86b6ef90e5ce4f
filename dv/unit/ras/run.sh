#!/usr/bin/env bash
# Builds the RAS testbench (ist_ras behind ist_regs) and runs every test on fixed seeds
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/ras}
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

rtl=(
  "$rtl_dir/ist_cfg_native_pkg.sv"
  "$rtl_dir/ist_pkg.sv"
  "$rtl_dir/ist_regs_pkg.sv"
  "$rtl_dir/ist_regs.sv"
  "$rtl_dir/ist_ras.sv"
)

# Test name, seed
tests=(
  "log 1"
  "counters 1"
  "threshold 1"
  "retire_fill 1"
  "retire_full 1"
  "retire_same_cycle 1"
  "retire_map 1"
  "retire_reset 1"
  "retire_random 1" "retire_random 2" "retire_random 3"
)
if [[ -n ${TESTS:-} ]]; then
  mapfile -t tests < <(printf '%s\n' "${tests[@]}" | grep -E "^(${TESTS// /|}) ")
fi

if ! verilator --binary -j 2 --output-split 20000 --output-split-cfuncs 2000 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timing --assert \
  -Wno-fatal -Wno-lint -Wno-style "${cover[@]}" --top-module tb_ras -Mdir "$build/obj" -o tb_ras \
  "${rtl[@]}" "$root/dv/unit/ras/tb_ras.sv" > "$build/build.log" 2>&1; then
  echo "BUILD FAILED, see $build/build.log"
  tail -n 20 "$build/build.log"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

pass=0
fail=0
for t in "${tests[@]}"; do
  read -r name seed <<< "$t"
  id="${name}_seed${seed}"
  log="$build/$id.log"
  timeout 300 "$build/obj/tb_ras" +test="$name" +seed="$seed" $(cover_file "$build/$id.native.dat") > "$log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q "^PASS $name" "$log" && ! grep -qE "^ERROR|%Error|Assertion failed" "$log"; then
    echo "PASS: $id"
    pass=$((pass + 1))
  else
    echo "FAIL: $id (exit $rc), see $log"
    grep -E "^ERROR|%Error|Assertion|^FAIL" "$log" | head -n 5 | sed 's/^/  /'
    fail=$((fail + 1))
  fi
done

echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
