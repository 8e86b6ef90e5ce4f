#!/usr/bin/env bash
# Builds the slice testbench at two sizes and runs every test on fixed seeds
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/slice}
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
  "$rtl_dir/ist_pkg.sv"
  "$rtl_dir/ist_cfg_native_pkg.sv"
  "$rtl_dir/ist_slice_pkg.sv"
  "$rtl_dir/ist_ecc_syn.sv"
  "$rtl_dir/ist_ecc_enc.sv"
  "$rtl_dir/ist_ecc_dec.sv"
  "$rtl_dir/ist_ram_sp.sv"
  "$rtl_dir/ist_fifo.sv"
  "$rtl_dir/ist_slice_lookup.sv"
  "$rtl_dir/ist_slice_fence.sv"
  "$rtl_dir/ist_slice_sweep.sv"
  "$rtl_dir/ist_slice_repair.sv"
  "$rtl_dir/ist_slice.sv"
)

# Test name, sets, seed
tests=(
  "init_probe 16 1" "init_probe 256 1"
  "fill_fence 16 1" "fill_fence 256 1"
  "scrub_cancel 16 1"
  "drop 16 1"
  "scrub_once 16 1" "scrub_once 256 1"
  "giant 16 1"
  "napot 16 1" "napot 256 1"
  "4k_2m 16 1" "4k_2m 256 1"
  "fence_timing 16 1" "fence_timing 256 1"
  "overlap 16 1"
  "evict 16 1" "evict 256 1"
  "global_mode 16 1" "global_switch_fill 16 1" "pbmte 16 1" "pbmte 256 1"
  "core_fence 16 1" "core_fence 256 1"
  "slice_fence_behind_fill 16 1" "slice_fence_behind_fill 256 1"
  "slice_fills_back_to_back 16 1"
  "slice_scrub_behind_fill 16 1" "slice_scrub_behind_fill 256 1"
  "slice_outcome_queue_full 16 1" "slice_outcome_queue_full 16 2"
  "reset_mid 16 7" "reset_mid 256 8"
  "stuck_retire 16 1" "stuck_retire 256 1"
  "sweep_probes 16 1" "sweep_probes 256 1"
  "guest_fence_probes 16 1" "guest_fence_probes 256 1"
  "guest_fence_no_slots 16 1" "guest_fence_no_slots 256 1"
  "sweep_fill_race 16 1" "sweep_fill_race 256 1" "sweep_fill_race 256 2"
  "sweep_repair_race 16 1" "sweep_repair_race 256 1"
  "fence_queued_error 16 1" "fence_queued_error 256 1"
  "split_superpage_fence 16 1" "split_superpage_fence 256 1"
  "vmid_fence 16 1" "vmid_fence 256 1"
  "slot_repair_race 16 1" "slot_repair_race 256 1"
  "slot_fill_race 16 1" "slot_fill_race 256 1"
  "random 16 1" "random 16 2" "random 256 3" "random_pbmt 16 1" "random_pbmt 256 2"
  "random_reset 16 4" "random_reset 256 5"
)

pass=0
fail=0

# TESTS names tests or runs as they are reported (evict, evict_s256_seed1), and only the
# sizes that those runs need are built
if [[ -n ${TESTS:-} ]]; then
  selected=()
  for token in ${TESTS}; do
    found=0
    for t in "${tests[@]}"; do
      read -r name sets seed <<< "$t"
      if [[ $token == "$name" || $token == "${name}_s${sets}_seed${seed}" ]]; then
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
# The slot tests and the tests of guest words need a slice built with VMID slots, as in
# the full build. The other tests run on the native build's slice, which has none.
slot_tests=" vmid_fence split_superpage_fence guest_fence_probes "
config_of() {
  if [[ $1 == slot_* || $slot_tests == *" $1 "* ]]; then echo "${2}_slots"; else echo "$2"; fi
}
declare -A needed
for t in "${tests[@]}"; do
  read -r name sets seed <<< "$t"
  needed[$(config_of "$name" "$sets")]=1
done

declare -A built
build_one() {
  local config=$1
  local sets=${config%_slots}
  local slots=0
  [[ $config == *_slots ]] && slots=1
  verilator --binary -j 4 --output-split 20000 --output-split-cfuncs 2000 \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timing --assert \
    -Wno-fatal -Wno-lint -Wno-style "${cover[@]}" \
    -GNUM_SETS="$sets" -GSLOTS="$slots" --top-module tb_slice -Mdir "$build/sets$config" -o tb_slice \
    "${rtl[@]}" "$root/dv/unit/slice/tb_slice.sv" > "$build/build_sets$config.log" 2>&1
}
declare -A pids
for config in "${!needed[@]}"; do
  build_one "$config" &
  pids[$config]=$!
done
for config in "${!needed[@]}"; do
  if wait "${pids[$config]}"; then
    built[$config]=1
  else
    echo "BUILD FAILED: $config sets, see $build/build_sets$config.log"
    tail -n 20 "$build/build_sets$config.log"
    built[$config]=0
  fi
done

for t in "${tests[@]}"; do
  read -r name sets seed <<< "$t"
  id="${name}_s${sets}_seed${seed}"
  config=$(config_of "$name" "$sets")
  if [[ ${built[$config]} != 1 ]]; then
    echo "FAIL: $id (no build)"
    fail=$((fail + 1))
    continue
  fi
  log="$build/$id.log"
  timeout 600 "$build/sets$config/tb_slice" +test="$name" +seed="$seed" $(cover_file "$build/$id.native.dat") > "$log" 2>&1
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
