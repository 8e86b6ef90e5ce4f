#!/usr/bin/env bash
# Build the top-level testbench once and run the top-level tests on fixed seeds.
# Usage: dv/run_top.sh [TEST:SEED ...]   (default: the full list below)
# PLUSARGS adds simulator arguments to every test, TIMEOUT limits each run in seconds
# (3600: the testbench's cycle watchdog finds hangs, and this only stops a stuck process),
# BUILD_JOBS bounds the build's compile jobs (8),
# RTL_DIR and BUILD_DIR build another copy of the RTL in another folder, and BUILD_ONLY=1
# stops after the build.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/top}
rtl=${RTL_DIR:-$root/rtl}
logs=$build/logs
# Tests run one per CPU (JOBS sets another count), so that a suite that ends last in
# make ci uses the whole machine; each run takes well under 100 MB
jobs=${JOBS:-$(nproc)}
mkdir -p "$logs"

default_tests=(
  smoke:1 sizes:1 sizes:2 faults:1 access_faults:1 merge:1 hit_under_miss:1 ctx_many:1
  l1_evict:1 dtlb_capacity:1 slice_evict:1 hart_local:1 global_mode:1 global_switch:1 global_clear:1
  global_switch_traffic:1 global_switch_traffic:2 global_switch_traffic:3
  random:1 random:2 random:3 random:4 random:5 random:6 random:7 random:8 random:9 random:10
  fence_race:1 fence_race:2 fence_race:3 fence_race:4 fence_race:5 fence_race:6 fence_race:7
  fence_race:8 fence_race:9 fence_race:10 fence_stale:1 fence_storm:1
  random_fast:1 random_fast:2 random_fast:3 random_fast:4 random_fast:5 random_fast:6 random_fast:7
  random_fast:8 random_fast:9 random_fast:10
  reset_traffic:1 reset_traffic:2 reset_fences:1 regs:1 watchdog:1 inject:1 inject_random:1 inject_l1:1 campaign:1 campaign:2 campaign:3 campaign_fence:1
  bcast_latency_addr:1 bcast_latency_all:1 bcast_random:1 bcast_queue_full:1
  perf_latency:1 perf_tput_4k:1 perf_tput_mix:1
  fence_stream_unrelated:1 fence_stream_covering:1 fence_stream_covering:2 fence_stream_covering:3
  stuck_bit_retire:1 napot_fence_every_region:1 bcast_irq_reset:1
  no_aw_native:1 local_fence_latency:1
  stuck_slice_word:1 stuck_giant_word:1 error_log:1 ce_threshold:1 bus_error_levels:1 watchdog_late:1
  wc_ue_shared_s1:1 r6_asid_flip:1 stuck_walk_cache_word:1
  bcast_answer_kept:1 bcast_answer_stream:1 bcast_answer_stream:2
  bcast_answer_spaced:1 bcast_answer_spaced:2 bcast_answer_spaced:3
  apb_first_cycle:1 bcast_region_rule:1
  bcast_stream_uncovered:1 bcast_stream_uncovered:2 bcast_stream_uncovered:3
  bcast_stream_walkers:1 bcast_stream_walkers:2 bcast_stream_walkers:3
  bcast_latency_forms:1 bcast_latency_forms:2 bcast_latency_forms:3
  iommu_forms:1 iommu_queue:1 iommu_reset:1 iommu_latency:1 iommu_stream:1 iommu_stream:2 iommu_stream:3
  iommu_race:1 iommu_race:2 iommu_race:3
  native_guest_form_latency:1 global_pbmte:1 park_local_fence:1
)
if [ $# -gt 0 ]; then tests=("$@"); else tests=("${default_tests[@]}"); fi

passed=0
failed=0
record() {
  if [ "$2" = pass ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
  if [ "$2" = pass ]; then echo "PASS $1"; else echo "FAIL $1"; fi
}

# Reference model unit tests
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

# Testbench self-test, without the design
if verilator "${vflags[@]}" --top-module ist_tb_selftest -Mdir "$build/selftest" -o Vist_tb_selftest \
  "$rtl/ist_pkg.sv" "${tb_files[@]:0:3}" "$root/dv/tb/ist_tb_selftest.sv" "$root/dv/model/ist_model.c" \
  >"$logs/selftest_build.log" 2>&1; then
  for run in "selftest +seed=1" "selftest_corrupt +seed=2 +corrupt=97" "selftest_drop +seed=3 +drop=211"; do
    name=${run%% *}
    # shellcheck disable=SC2086
    "$build/selftest/Vist_tb_selftest" ${run#* } +verilator+rand+reset+2 >"$logs/$name.log" 2>&1
    if grep -q "^RESULT $name seed [0-9]* PASS" "$logs/$name.log"; then record "$name" pass; else record "$name" fail; fi
  done
else
  record selftest fail
  record selftest_corrupt fail
  record selftest_drop fail
fi

# One shared build of ist_top and the testbench (SKIP_BUILD=1 reuses the last one)
if [ "${SKIP_BUILD:-0}" = 1 ] && [ -x "$build/Vist_tb_top" ]; then
  :
elif ! verilator "${vflags[@]}" "${cover[@]}" --top-module ist_tb_top -Mdir "$build" -o Vist_tb_top \
  -F "$rtl/ist_native.f" "${tb_files[@]}" "$root/dv/tb/ist_tb_top.sv" "${cover_tb[@]}" "$root/dv/model/ist_model.c" \
  >"$logs/build.log" 2>&1; then
  echo "top-level build failed, see $logs/build.log"
  for t in "${tests[@]}"; do record "$t" fail; done
  echo "$passed passed, $failed failed"
  exit 1
fi

run_one() {
  local name=${1%%:*}
  local seed=${1##*:}
  local log=$logs/${name}_$seed.log
  local start=$SECONDS
  local dat=()
  [ "${COVERAGE:-0}" = 1 ] && dat=(+verilator+coverage+file+"$logs/${name}_$seed.native.dat")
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
if [ "${BUILD_ONLY:-0}" = 1 ]; then
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
fi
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
for t in "${tests[@]}"; do
  grep -h "^FIGURE" "$logs/${t%%:*}_${t##*:}.log" 2>/dev/null
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
