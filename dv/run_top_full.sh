#!/usr/bin/env bash
# Build the full-build testbench once and run the two-stage tests on fixed seeds.
# Usage: dv/run_top_full.sh [TEST:SEED ...]   (default: the full list below)
# BUILD_ONLY=1 stops after the build, so that a build slot is not held while tests run.
# PLUSARGS adds simulator arguments to every test, TIMEOUT limits each run in seconds
# (3600: the testbench's cycle watchdog finds hangs, and this only stops a stuck process),
# RTL_DIR and BUILD_DIR build another copy of the RTL in another folder.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/top_full}
rtl=${RTL_DIR:-$root/rtl}
logs=$build/logs
# Tests run one per CPU (JOBS sets another count), so that a suite that ends last in
# make ci uses the whole machine; each run takes well under 100 MB
jobs=${JOBS:-$(nproc)}
mkdir -p "$logs"

default_tests=(
  two_stage_smoke:1 ctx_many:1 two_stage_sizes:1 two_stage_sizes:2 guest_faults:1
  two_stage_random:1 two_stage_random:2 two_stage_random:3 r1_merge:1 r1_merge:2
  split_superpage:1 split_superpage:2 smoke:1 dtlb_capacity:1 random:1 random:2 random:3 random_fast:1 random_fast:2 random_fast:3
  fence_race:1 fence_race:2 fence_race:3 hart_local:1 global_mode:1 global_switch:1
  global_switch_traffic:1 global_switch_traffic:2 global_switch_traffic:3
  bcast_latency_addr:1 bcast_latency_all:1 bcast_random:1 bcast_queue_full:1 fence_storm:1
  fence_stream_unrelated:1 fence_stream_covering:1 fence_stream_covering:2 fence_stream_covering:3
  bcast_during_gstage_read:1
  svadu_two_stage_random:1 svadu_two_stage_random:2 svadu_two_stage_random:3 svadu_r2_gstage_wp:1 svadu_r2_d_both:1
  svadu_merged_load_store:1 svadu_compare_fail:1 svadu_atomic_slverr:1 svadu_atomic_decerr:1
  svadu_no_atomic_region:1 svadu_off:1 svadu_store_under_loads:1
  campaign:1
  vmid_many:1 vmid_many:2 vmid_late_fill:1 vmid_late_fill:2 vmid_late_fill:3
  bcast_latency_gvma_addr:1 bcast_latency_vvma_addr:1 bcast_latency_vmid:1 bcast_latency_nested:1
  local_fence_latency:1
  stuck_slice_word:1 stuck_giant_word:1 bus_error_levels:1
  bcast_gvma_vs_leaf:1 mxr_table_page:1 wc_ue_shared_s1:1 wc_ue_shared_g:1 wc_ue_shared_gpa:1
  r6_vmid_flip:1
  bcast_answer_kept:1 bcast_answer_stream:1 bcast_answer_stream:2
  bcast_answer_spaced:1 bcast_answer_spaced:2 bcast_answer_spaced:3
  reset_traffic:1 reset_traffic:2 reset_fences:1 watchdog:1 stuck_bit_retire:1 regs:1 faults:1
  stuck_walk_cache_word:1 svadu_b_late:1 svadu_b_late_random:1
  apb_first_cycle:1 bcast_region_rule:1
  bcast_stream_uncovered:1 bcast_stream_uncovered:2 bcast_stream_uncovered:3
  bcast_stream_walkers:1 bcast_stream_walkers:2 bcast_stream_walkers:3
  bcast_stream_gvma_pages:1 bcast_stream_gvma_pages:2 bcast_stream_gvma_pages:3
  gvma_addr_cover:1 gvma_addr_cover:2 gvma_addr_cover:3
  bcast_latency_forms:1 bcast_latency_forms:2 bcast_latency_forms:3
  iommu_forms:1 iommu_queue:1 iommu_reset:1 iommu_latency:1 iommu_nested:1
  iommu_stream:1 iommu_stream:2 iommu_stream:3 iommu_race:1 iommu_race:2 iommu_race:3
  g_only_wide_va:1 global_pbmte:1 merged_load_failed_update:1 load_in_store_stream:1 park_local_fence:1
)
if [ $# -gt 0 ]; then tests=("$@"); else tests=("${default_tests[@]}"); fi

passed=0
failed=0
record() {
  if [ "$2" = pass ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
  if [ "$2" = pass ]; then echo "PASS $1"; else echo "FAIL $1"; fi
}

# Reference model unit tests, two-stage checks included
if gcc -O2 -Wall -Wextra -o "$build/test_model" "$root/dv/model/test_model.c" \
  "$root/dv/model/ist_model.c" >"$logs/model_unit.log" 2>&1 &&
  "$build/test_model" >>"$logs/model_unit.log" 2>&1; then
  record model_unit pass
else
  record model_unit fail
fi

tb_files=(
  "$root/dv/tb/ist_tb_pkg.sv" "$root/dv/tb/ist_tb_core.sv" "$root/dv/tb/ist_tb_axi.sv"
  "$root/dv/tb/ist_tb_apb.sv" "$root/dv/tb/ist_tb_iommu.sv"
)
vflags=(--binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique -j "${BUILD_JOBS:-8}" --output-split 10000 --output-split-cfuncs 2000 -I"$root/dv/tb"
  -CFLAGS "-I$root/dv/model" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")

# COVERAGE=1 instruments the design build for line and branch coverage and the
# testbench's cover points, and each run writes its own data file next to its log
cover=()
cover_tb=()
if [ "${COVERAGE:-0}" = 1 ]; then
  cover=(--coverage-line --coverage-user "$root/dv/coverage.vlt")
  cover_tb=("$root/dv/tb/ist_tb_cover.sv")
  rm -f "$logs"/*.dat
fi

# One shared build of the full configuration (SKIP_BUILD=1 reuses the last one)
if [ "${SKIP_BUILD:-0}" = 1 ] && [ -x "$build/Vist_tb_top" ]; then
  :
elif ! verilator "${vflags[@]}" "${cover[@]}" --top-module ist_tb_top -Mdir "$build" -o Vist_tb_top \
  -F "$rtl/ist_full.f" "${tb_files[@]}" "$root/dv/tb/ist_tb_top.sv" "${cover_tb[@]}" "$root/dv/model/ist_model.c" \
  >"$logs/build.log" 2>&1; then
  echo "full-build testbench failed to build, see $logs/build.log"
  for t in "${tests[@]}"; do record "$t" fail; done
  echo "$passed passed, $failed failed"
  exit 1
fi

if [ "${BUILD_ONLY:-0}" = 1 ]; then
  echo "$passed passed, $failed failed"
  exit 0
fi

run_one() {
  local name=${1%%:*}
  local seed=${1##*:}
  local log=$logs/${name}_$seed.log
  local start=$SECONDS
  local dat=()
  [ "${COVERAGE:-0}" = 1 ] && dat=(+verilator+coverage+file+"$logs/${name}_$seed.full.dat")
  # shellcheck disable=SC2086
  timeout "${TIMEOUT:-3600}" "$build/Vist_tb_top" +test="$name" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 "${dat[@]}" ${PLUSARGS:-} >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^RESULT $name seed $seed PASS" "$log"; then
    echo pass >"$log.status"
  else
    echo fail >"$log.status"
  fi
  echo $((SECONDS - start)) >"$log.secs"
  return 0
}

echo "build: $SECONDS s wall"
tests_start=$SECONDS

# The longest runs start first, so that the suite does not end on one of them alone: the
# campaign runs, then the tests that took 250 s or more in an instrumented run of make ci
long_tests=(campaign r6_vmid_flip r6_asid_flip bcast_answer_spaced bcast_answer_kept vmid_late_fill split_superpage
  fence_storm bcast_random)
order=()
for l in "${long_tests[@]}"; do
  for t in "${tests[@]}"; do [[ ${t%%:*} == "$l" ]] && order+=("$t"); done
done
for t in "${tests[@]}"; do [[ " ${long_tests[*]} " == *" ${t%%:*} "* ]] || order+=("$t"); done

running=0
for t in "${order[@]}"; do
  run_one "$t" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait
echo "tests: $((SECONDS - tests_start)) s wall"
# The ten longest runs, to see where the suite's time goes
for t in "${tests[@]}"; do
  echo "$(cat "$logs/${t%%:*}_${t##*:}.log.secs" 2>/dev/null || echo 0) $t"
done | sort -rn | head -n 10 | awk '{print "slowest: " $2 " " $1 " s"}'

for t in "${tests[@]}"; do
  log=$logs/${t%%:*}_${t##*:}.log
  record "$t" "$(cat "$log.status" 2>/dev/null || echo fail)"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
