#!/usr/bin/env bash
# Builds the VMID slot testbench (slot table and two slices) and runs every test
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/slots}
mkdir -p "$build"

rtl=(
  "$rtl_dir/ist_cfg_full_pkg.sv"
  "$rtl_dir/ist_pkg.sv"
  "$rtl_dir/ist_slice_pkg.sv"
  "$rtl_dir/ist_ecc_syn.sv"
  "$rtl_dir/ist_ecc_enc.sv"
  "$rtl_dir/ist_ecc_dec.sv"
  "$rtl_dir/ist_ram_sp.sv"
  "$rtl_dir/ist_fifo.sv"
  "$rtl_dir/ist_rr_arb.sv"
  "$rtl_dir/ist_slice_lookup.sv"
  "$rtl_dir/ist_slice.sv"
  "$rtl_dir/ist_shoot_slots.sv"
)

# Test name and sets. The tests are directed, so they take no seed.
tests=(
  "alloc 16"
  "retire_fence 16" "retire_fence 256"
  "fence_kinds 16"
  "exhaust 16" "exhaust 256"
  "late_fill 16" "late_fill 256"
  "held 16"
  "reset_mid 16" "reset_mid 256"
)

pass=0
fail=0
declare -A built
build_one() {
  local sets=$1
  verilator --binary -j 4 --output-groups 0 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" --timing --assert \
    -Wno-fatal -Wno-lint -Wno-style \
    -GNUM_SETS="$sets" --top-module tb_slots -Mdir "$build/sets$sets" -o tb_slots \
    "${rtl[@]}" "$root/dv/unit/slots/tb_slots.sv" > "$build/build_sets$sets.log" 2>&1
}
for sets in 16 256; do
  if build_one "$sets"; then
    built[$sets]=1
  else
    echo "BUILD FAILED: $sets sets, see $build/build_sets$sets.log"
    tail -n 20 "$build/build_sets$sets.log"
    built[$sets]=0
  fi
done

for t in "${tests[@]}"; do
  read -r name sets <<< "$t"
  id="${name}_s${sets}"
  if [[ ${built[$sets]} != 1 ]]; then
    echo "FAIL: $id (no build)"
    fail=$((fail + 1))
    continue
  fi
  log="$build/$id.log"
  timeout 600 "$build/sets$sets/tb_slots" +test="$name" > "$log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q "^PASS $name" "$log" && ! grep -qE "^ERROR|%Error|Assertion failed" "$log"; then
    echo "PASS: $id"
    grep '^INFO' "$log" | sed 's/^/  /'
    pass=$((pass + 1))
  else
    echo "FAIL: $id (exit $rc), see $log"
    grep -E "^ERROR|%Error|Assertion|^FAIL" "$log" | head -n 5 | sed 's/^/  /'
    fail=$((fail + 1))
  fi
done

echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
