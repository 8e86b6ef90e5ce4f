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
all_tests+=" ctx_one ctx_switch ctx_full ctx_reset mode_switch guest_range"
read -r -a tests <<<"${TESTS:-$all_tests}"
read -r -a seeds <<<"${SEEDS:-1 2 3}"

# Guest requests need the full build. Every other test runs on the native build.
full_tests=" guest_range "
config_of() {
  if [[ $full_tests == *" $1 "* ]]; then echo full; else echo native; fi
}

rtl=(ist_pkg.sv ist_ecc_syn.sv ist_ecc_enc.sv ist_fifo.sv ist_plru.sv
  ist_core_port_l1.sv ist_core_port_missq.sv ist_core_port.sv)

# Unoptimized C++ split into small functions builds quickly, and the tests are short
declare -A built
for t in "${tests[@]}"; do
  config=$(config_of "$t")
  [[ -n ${built[$config]:-} ]] && continue
  srcs=("$rtl_dir/ist_cfg_${config}_pkg.sv")
  for f in "${rtl[@]}"; do srcs+=("$rtl_dir/$f"); done
  srcs+=("$root/dv/unit/core_port/core_port_model_pkg.sv" "$root/dv/unit/core_port/tb_core_port.sv")
  if verilator --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style "${cover[@]}" \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --output-split 20000 --output-split-cfuncs 2000 \
    -x-assign unique -x-initial unique --top-module tb_core_port -Mdir "$build/obj_$config" \
    -o tb_core_port "${srcs[@]}" >"$build/build_$config.log" 2>&1; then
    built[$config]=1
  else
    tail -n 30 "$build/build_$config.log"
    echo "FAIL build ($config)"
    built[$config]=0
  fi
done

pass=0
fail=0
for t in "${tests[@]}"; do
  config=$(config_of "$t")
  for s in "${seeds[@]}"; do
    log="$build/${t}_${s}.log"
    if [[ ${built[$config]} != 1 ]]; then
      fail=$((fail + 1))
      echo "FAIL ${t}_seed$s (no $config build)"
      continue
    fi
    timeout 600 "$build/obj_$config/tb_core_port" +test="$t" +seed="$s" +verilator+seed+"$s" \
      +verilator+rand+reset+2 $(cover_file "$build/${t}_$s.$config.dat") >"$log" 2>&1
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
