#!/usr/bin/env bash
# Builds the VMID slot testbench (slot table and two slices) and runs every test
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/slots}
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
  "$rtl_dir/ist_slice_fence.sv"
  "$rtl_dir/ist_slice_sweep.sv"
  "$rtl_dir/ist_slice_repair.sv"
  "$rtl_dir/ist_slice.sv"
  "$rtl_dir/ist_shoot_slots.sv"
)
port_rtl=(
  "$rtl_dir/ist_cfg_full_pkg.sv"
  "$rtl_dir/ist_pkg.sv"
  "$rtl_dir/ist_ecc_syn.sv"
  "$rtl_dir/ist_ecc_enc.sv"
  "$rtl_dir/ist_fifo.sv"
  "$rtl_dir/ist_plru.sv"
  "$rtl_dir/ist_rr_arb.sv"
  "$rtl_dir/ist_core_port_l1.sv"
  "$rtl_dir/ist_core_port_missq.sv"
  "$rtl_dir/ist_core_port.sv"
  "$rtl_dir/ist_shoot_slots.sv"
)

# Test name and build. The tests are directed, so they take no seed.
tests=(
  "alloc 16"
  "retire_fence 16" "retire_fence 256"
  "fence_kinds 16"
  "exhaust 16" "exhaust 256" "victim_order 16"
  "late_fill 16" "late_fill 256"
  "held 16" "held_full 16"
  "reset_mid 16" "reset_mid 256"
  "retire_all 16" "retire_all 256" "retire_all_busy 16" "retire_all_busy 256"
  "retire_all_mid_pass 16" "retire_all_mid_pass 256" "retire_all_race 16"
  "port_request port" "port_retire_waiting port" "port_held port"
)

pass=0
fail=0

# TESTS names tests or runs as they are reported (held, late_fill_256), and only the builds
# that those runs need are made
if [[ -n ${TESTS:-} ]]; then
  selected=()
  for token in ${TESTS}; do
    found=0
    for t in "${tests[@]}"; do
      read -r name sets <<< "$t"
      if [[ $token == "$name" || $token == "${name}_$sets" ]]; then
        selected+=("$t")
        found=1
      fi
    done
    if [[ $found -eq 0 ]]; then
      echo "FAIL $token (no such test)"
      fail=$((fail + 1))
    fi
  done
  tests=("${selected[@]}")
fi
declare -A needed
for t in "${tests[@]}"; do
  read -r name sets <<< "$t"
  needed[$sets]=1
done

declare -A built
# A build is named by its slice size, or "port" for the port testbench
build_one() {
  local name=$1
  local top=tb_slots
  local srcs=("${rtl[@]}" "$root/dv/unit/slots/tb_slots.sv")
  local params=(-GNUM_SETS="$name")
  if [[ $name == port ]]; then
    top=tb_slots_port
    srcs=("${port_rtl[@]}" "$root/dv/unit/slots/tb_slots_port.sv")
    params=()
  fi
  verilator --binary -j 4 --output-split 20000 --output-split-cfuncs 2000 \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timing --assert \
    -Wno-fatal -Wno-lint -Wno-style "${cover[@]}" "${params[@]}" --top-module "$top" -Mdir "$build/$name" -o tb \
    "${srcs[@]}" > "$build/build_$name.log" 2>&1
}
for b in 16 256 port; do
  [[ -z ${needed[$b]:-} ]] && continue
  if build_one "$b"; then
    built[$b]=1
  else
    echo "BUILD FAILED: $b, see $build/build_$b.log"
    tail -n 20 "$build/build_$b.log"
    built[$b]=0
  fi
done

for t in "${tests[@]}"; do
  read -r name sets <<< "$t"
  id="${name}_$sets"
  if [[ ${built[$sets]} != 1 ]]; then
    echo "FAIL: $id (no build)"
    fail=$((fail + 1))
    continue
  fi
  log="$build/$id.log"
  timeout 600 "$build/$sets/tb" +test="$name" $(cover_file "$build/$id.full.dat") > "$log" 2>&1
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
