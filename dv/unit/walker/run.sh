#!/usr/bin/env bash
# Build the walker pool testbench for each build and run every test on its fixed seeds
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/walker}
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

native_tests="random_sv39 random_sv48 nocache global merge errors fence fence_bcast fence_mix fence_storm answer_race bcast_late_port bcast_region
  pmp_fair watchdog full bcast_stream_count bcast_rotate merge_pbmte"
full_tests="nested nested_nocache nested_global nested_errors nested_fence random_sv48 fence_mix bcast_stream_count bcast_rotate
  bcast_gvma_stream bcast_gvma_fault bcast_gvma_flight bcast_gvma_table nested_pbmte"
# Six ports give 96 requester slots, so the table's pointers wrap at a count that is not a power of two
ports6_tests="random_sv39 merge fence_bcast full"
ad_tests="s_load_a s_store_ad s_store_d s_store_denied svade compare_fail amo_error no_atomics merge_load_store
  merge_store_load store_among_loads nested_store nested_load nested_write_protected nested_vs_svade g_only
  merge_fail_r merge_fail_b merge_fail_both merge_fail_pmp merge_fail_needed nested_merge_wp nested_park_wp nested_merge_vs_error
  nested_merge_g_error nested_merge_needed"

# TESTS names runs as they are reported (native_fence_seed2, full_ad_g_only_seed1), and
# only the builds that those runs need are made. BUILD_ONLY=1 builds and runs nothing,
# SKIP_BUILD=1 runs on the builds already there.
wanted() {
  [ -z "${TESTS:-}" ] || [[ " $(echo $TESTS) " == *" $1 "* ]]
}

seeds_of() {
  local cfg=$1 t=$2
  if [ "$cfg" = ports6 ]; then
    echo 1
    return
  fi
  case $t in
    fence* | nested | nested_fence | answer_race) echo 1 2 3 4 ;;
    *) echo 1 2 ;;
  esac
}

# Runs of one build: cfg, bench, then each run's name
runs_of() {
  local cfg=$1 bench=$2 tests t s
  if [ "$bench" = tb_walker ]; then
    case $cfg in
      native) tests=$native_tests ;;
      full) tests=$full_tests ;;
      *) tests=$ports6_tests ;;
    esac
    for t in $tests; do
      for s in $(seeds_of "$cfg" "$t"); do wanted "${cfg}_${t}_seed$s" && echo "$t $s ${cfg}_${t}_seed$s"; done
    done
  else
    # The native build checks that the walker stays Svade whatever the test asks
    if [ "$cfg" = native ]; then tests=svade; else tests=$ad_tests; fi
    for t in $tests; do
      for s in 1 2; do wanted "${cfg}_ad_${t}_seed$s" && echo "$t $s ${cfg}_ad_${t}_seed$s"; done
    done
  fi
}

# Each generated file is compiled on its own and long functions are split, so that no
# compilation is long and a mutant build takes every unchanged object from ccache
vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --build-jobs "${BUILD_JOBS:-2}"
  --output-groups 0 --output-split 10000 --output-split-cfuncs 1000 -CFLAGS -O1)

build_one() {
  local obj=$1 bench=$2 log=$3
  shift 3
  TIMEFORMAT="%R %U %S"
  { time verilator "${vflags[@]}" "${cover[@]}" --top-module "$bench" "$@" -Mdir "$obj" -o "$bench" \
    "${rtl[@]}" "$root/dv/unit/walker/$bench.sv" >"$log" 2>&1; } 2>"$log.time"
  local rc=$?
  read -r wall user sys <"$log.time"
  echo "build $(basename "$obj"): ${wall%.*} s wall, $(awk -v u="$user" -v s="$sys" 'BEGIN {printf "%d", u + s}') s CPU"
  return $rc
}

passed=0
failed=0
declare -A built
declare -A seen
for cfg in native full ports6; do
  pkg=$cfg
  [ $cfg = ports6 ] && pkg=native
  rtl=("$rtl_dir/ist_cfg_${pkg}_pkg.sv" "$rtl_dir/ist_pkg.sv" "$rtl_dir/ist_walker_pkg.sv"
    "$rtl_dir/ist_fifo.sv" "$rtl_dir/ist_rr_arb.sv" "$rtl_dir/ist_walker_pte.sv" "$rtl_dir/ist_walker_next.sv"
    "$rtl_dir/ist_walker_req.sv" "$rtl_dir/ist_walker_step.sv" "$rtl_dir/ist_walker.sv")

  for bench in tb_walker tb_walker_ad; do
    params=()
    [ $cfg = ports6 ] && params=(-GNP=6)
    runs=$(runs_of $cfg $bench)
    [ -z "$runs" ] && [ -n "${TESTS:-}" ] && continue

    # The A/D testbench takes no parameter, so the six-port runs use the native build
    obj=$build/obj_$cfg
    log=$build/build_$cfg.log
    if [ $bench = tb_walker_ad ]; then
      obj=$build/obj_ad_$pkg
      log=$build/build_ad_$pkg.log
      params=()
    fi
    if [ -z "${SKIP_BUILD:-}" ] && [ -z "${built[$obj]:-}" ]; then
      if ! build_one "$obj" $bench "$log" "${params[@]}"; then
        tail -20 "$log"
        echo "BUILD FAILED ($bench, $cfg)"
        failed=$((failed + 1))
        continue
      fi
      built[$obj]=1
    fi
    [ -n "${BUILD_ONLY:-}" ] && continue

    limit=600
    [ $bench = tb_walker_ad ] && limit=120
    # Runs go side by side, RUN_JOBS at a time, and are judged in list order
    while read -r t s name; do
      [ -z "$name" ] && continue
      seen[$name]=1
      timeout $limit "$obj/$bench" +test=$t +seed=$s $(cover_file "$build/$name.$pkg.dat") >"$build/$name.log" 2>&1 &
      while [ "$(jobs -rp | wc -l)" -ge "${RUN_JOBS:-3}" ]; do wait -n; done
    done <<<"$runs"
    wait
    while read -r t s name; do
      [ -z "$name" ] && continue
      log=$build/$name.log
      if grep -q "^PASS" "$log" && ! grep -qi "assert\|%Error" "$log"; then
        passed=$((passed + 1))
        echo "PASS $name"
      else
        failed=$((failed + 1))
        echo "FAIL $name (see $log)"
      fi
    done <<<"$runs"
  done
done

if [ -z "${BUILD_ONLY:-}" ]; then
  for name in ${TESTS:-}; do
    if [ -z "${seen[$name]:-}" ]; then
      echo "FAIL $name (no such run)"
      failed=$((failed + 1))
    fi
  done
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
