#!/usr/bin/env bash
# Builds and runs the walk cache testbenches (native, and the G-stage caches of the full build);
# the last line is the pass/fail count
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build/walk_cache}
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

# Testbench, build and the tests it runs, in its own order
benches=(
  "tb_walk_cache native deepest_level capacity_and_replacement fence_forms single_error_scrub double_error_drop
    asid_flip_fence repair_meets_sweep random_exact random_eviction random_injection reset_in_traffic"
  "tb_walk_cache_g full g_table_levels gpa_leaf_sizes g_capacity_and_replacement gpa_capacity_and_replacement
    gvma_fences g_single_double_injection gpa_single_double_injection vmid_flip_fence g_random_exact
    g_random_eviction g_random_injection g_reset_in_traffic"
  "tb_walk_cache_stuck full stuck_first_stage stuck_g_stage stuck_gpa"
)

# Without TESTS each testbench runs all its tests in one simulation. TESTS names tests as
# they are reported, and each of them runs alone. BUILD_ONLY=1 builds and runs nothing,
# SKIP_BUILD=1 runs on the builds already there.
total_pass=0
total_fail=0
known=" "
for entry in "${benches[@]}"; do
  read -r -a words <<<"$(echo $entry)"
  top=${words[0]}
  cfg=${words[1]}
  known+="${words[*]:2} "
  runs=("")
  if [[ -n ${TESTS:-} ]]; then
    runs=()
    for t in "${words[@]:2}"; do
      [[ " $(echo $TESTS) " == *" $t "* ]] && runs+=("$t")
    done
    [[ ${#runs[@]} -eq 0 ]] && continue
  fi
  sources=(
    "$rtl_dir/ist_cfg_${cfg}_pkg.sv"
    "$rtl_dir/ist_pkg.sv"
    "$rtl_dir/ist_ecc_syn.sv"
    "$rtl_dir/ist_ecc_enc.sv"
    "$rtl_dir/ist_ecc_dec.sv"
    "$rtl_dir/ist_plru.sv"
    "$rtl_dir/ist_walk_cache_g.sv"
    "$rtl_dir/ist_walk_cache_gpa.sv"
    "$rtl_dir/ist_walk_cache.sv"
    "$root/dv/unit/walk_cache/$top.sv"
  )
  obj=$build/obj-$top

  # Each generated file is compiled on its own, so a mutant build takes every object that
  # its mutation leaves unchanged from ccache
  if [[ -z ${SKIP_BUILD:-} ]]; then
    TIMEFORMAT="%R %U %S"
    { time verilator --binary --timing --assert --build-jobs "${BUILD_JOBS:-2}" -Wno-fatal "${cover[@]}" --top-module "$top" \
      --output-groups 0 --output-split 10000 --output-split-cfuncs 1000 \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      -Mdir "$obj" "${sources[@]}" >"$build/build-$top.log" 2>&1; } 2>"$build/build-$top.time"
    rc=$?
    read -r wall user sys <"$build/build-$top.time"
    echo "build $top: ${wall%.*} s wall, $(awk -v u="$user" -v s="$sys" 'BEGIN {printf "%d", u + s}') s CPU"
    if [[ $rc -ne 0 ]]; then
      tail -n 30 "$build/build-$top.log"
      echo "BUILD FAILED ($top)"
      total_fail=$((total_fail + 1))
      continue
    fi
  fi
  [[ -n ${BUILD_ONLY:-} ]] && continue

  for t in "${runs[@]}"; do
    log=$build/sim-$top${t:+-$t}.log
    "$obj/V$top" ${t:++test=$t} $(cover_file "${log%.log}.$cfg.dat") 2>&1 | tee "$log"
    rc=${PIPESTATUS[0]}
    summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
    if [[ -z $summary ]]; then
      # Name the test that was running: the first of the list with no result
      current=$t
      if [[ -z $current ]]; then
        for name in "${words[@]:2}"; do
          if ! grep -qE "^(PASS|FAIL) $name " "$log"; then
            current=$name
            break
          fi
        done
      fi
      echo "FAIL ${current:-$top} (simulation ended without a result, exit $rc)"
      total_fail=$((total_fail + 1))
      continue
    fi
    passed=$(echo "$summary" | awk '{print $1}')
    failed=$(echo "$summary" | awk '{print $3}')
    if [[ $rc -ne 0 ]] || grep -q '%Error' "$log"; then
      echo "simulation reported an error (exit $rc)"
      failed=$((failed + 1))
    fi
    if [[ -n $t && $passed -eq 0 && $failed -eq 0 ]]; then
      echo "FAIL $t (not run)"
      failed=1
    fi
    total_pass=$((total_pass + passed))
    total_fail=$((total_fail + failed))
  done
done

if [[ -z ${BUILD_ONLY:-} ]]; then
  for t in ${TESTS:-}; do
    if [[ $known != *" $t "* ]]; then
      echo "FAIL $t (no such test)"
      total_fail=$((total_fail + 1))
    fi
  done
fi

echo "$total_pass passed, $total_fail failed"
[[ $total_fail -eq 0 ]]
