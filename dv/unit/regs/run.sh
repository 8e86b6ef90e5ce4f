#!/usr/bin/env bash
# Register file and RAS unit tests
set -u
root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${BUILD_DIR:-$root/build/regs}"
mkdir -p "$build"

rtl="${RTL_DIR:-$root/rtl}"
sources=(
  "$rtl/ist_cfg_native_pkg.sv"
  "$rtl/ist_pkg.sv"
  "$rtl/ist_regs_pkg.sv"
  "$rtl/ist_regs.sv"
  "$rtl/ist_ras.sv"
  "$root/dv/unit/regs/tb_regs.sv"
)

if ! verilator --binary --timing --assert -j 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_regs -Mdir "$build/obj" -o tb_regs "${sources[@]}" >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "BUILD FAILED"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
for seed in 1 2 3; do
  log="$build/seed$seed.log"
  "$build/obj/tb_regs" +seed=$seed >"$log" 2>&1
  grep -E "^(PASS|FAIL)|FAIL at|Assertion|%Error" "$log" | sed "s/^/seed $seed: /"
  result=$(grep -E "^RESULT [0-9]+ passed, [0-9]+ failed$" "$log" | tail -1)
  if [ -z "$result" ]; then
    echo "seed $seed: simulation ended without a result"
    failed=$((failed + 1))
    continue
  fi
  p=$(echo "$result" | awk '{print $2}')
  f=$(echo "$result" | awk '{print $4}')
  passed=$((passed + p))
  failed=$((failed + f))
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
