#!/usr/bin/env bash
# Builds the core port testbench and runs every test on fixed seeds
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/core_port}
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

rtl_dir=${RTL_DIR:-$root/rtl}
all_tests="hit_latency hits_under_miss answer_slot answer_wait miss_stream full_missq evict overlap napot perm bare noncanonical"
all_tests+=" fence fence_marks fence_giant fence_near_page fence_storm fence_race inject inject_match retire reset random"
all_tests+=" ctx_one ctx_switch ctx_full ctx_reset mode_switch"
read -r -a tests <<<"${TESTS:-$all_tests}"
read -r -a seeds <<<"${SEEDS:-1 2 3}"

rtl=(ist_cfg_native_pkg.sv ist_pkg.sv ist_ecc_syn.sv ist_ecc_enc.sv ist_fifo.sv ist_plru.sv
  ist_core_port_l1.sv ist_core_port_missq.sv ist_core_port.sv)
srcs=()
for f in "${rtl[@]}"; do srcs+=("$rtl_dir/$f"); done
srcs+=("$root/dv/unit/core_port/core_port_model_pkg.sv" "$root/dv/unit/core_port/tb_core_port.sv")

# Unoptimized C++ split into small functions builds quickly, and the tests are short
if ! verilator --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style "${cover[@]}" \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --output-split 20000 --output-split-cfuncs 2000 \
  -x-assign unique -x-initial unique --top-module tb_core_port -Mdir "$build/obj" \
  -o tb_core_port "${srcs[@]}" >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL build"
  echo "0 passed, 1 failed"
  exit 1
fi

pass=0
fail=0
for t in "${tests[@]}"; do
  for s in "${seeds[@]}"; do
    log="$build/${t}_${s}.log"
    timeout 600 "$build/obj/tb_core_port" +test="$t" +seed="$s" +verilator+seed+"$s" \
      +verilator+rand+reset+2 $(cover_file "$build/${t}_$s.native.dat") >"$log" 2>&1
    rc=$?
    if [[ $rc -eq 0 ]] && grep -q "^PASS $t" "$log"; then
      pass=$((pass + 1))
      echo "PASS ${t}_seed$s"
    else
      fail=$((fail + 1))
      echo "FAIL ${t}_seed$s (exit $rc, see $log)"
      grep -m 5 -E "ERROR|Assertion|%Error|FAIL" "$log"
    fi
  done
done

echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
