#!/usr/bin/env bash
# Fence engine unit tests
set -u
root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${BUILD_DIR:-$root/build/shoot}"
mkdir -p "$build"

rtl="${RTL_DIR:-$root/rtl}"
sources=(
  "$rtl/ist_cfg_native_pkg.sv"
  "$rtl/ist_pkg.sv"
  "$rtl/ist_regs_pkg.sv"
  "$rtl/ist_fifo.sv"
  "$rtl/ist_rr_arb.sv"
  "$rtl/ist_shoot.sv"
  "$root/dv/unit/shoot/tb_shoot.sv"
)

if ! verilator --binary --timing --assert -j 4 --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_shoot -Mdir "$build/obj" -o tb_shoot "${sources[@]}" >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "BUILD FAILED"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
for seed in 1 2 3; do
  log="$build/seed$seed.log"
  "$build/obj/tb_shoot" +seed=$seed >"$log" 2>&1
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
