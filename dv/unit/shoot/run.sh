#!/usr/bin/env bash
# Fence engine unit tests
set -u
root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${BUILD_DIR:-$root/build/shoot}"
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

rtl="${RTL_DIR:-$root/rtl}"

# The bench builds once with each configuration package. Native runs are reported with a
# native_ prefix (native_h_forms_seed1), and a list that names runs of one build only
# builds that one.
configs=()
if [[ -z ${TESTS:-} ]]; then
  configs=(full native)
else
  for token in ${TESTS}; do
    if [[ $token == native_* ]]; then want=native; else want=full; fi
    [[ " ${configs[*]} " == *" $want "* ]] || configs+=("$want")
  done
fi

for config in "${configs[@]}"; do
  sources=(
    "$rtl/ist_cfg_${config}_pkg.sv"
    "$rtl/ist_pkg.sv"
    "$rtl/ist_regs_pkg.sv"
    "$rtl/ist_fifo.sv"
    "$rtl/ist_rr_arb.sv"
    "$rtl/ist_shoot_iommu.sv"
    "$rtl/ist_shoot.sv"
    "$root/dv/unit/shoot/tb_shoot.sv"
  )
  if ! verilator --binary --timing --assert -j 4 --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Wno-fatal -Wno-lint -Wno-style "${cover[@]}" \
    --top-module tb_shoot -Mdir "$build/obj_$config" -o tb_shoot "${sources[@]}" >"$build/build_$config.log" 2>&1; then
    cat "$build/build_$config.log"
    echo "BUILD FAILED"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# TESTS names tests or runs as they are reported (each_kind, each_kind_seed2), and each
# of them runs alone
runs=()
for seed in 1 2 3; do
  if [[ -z ${TESTS:-} ]]; then
    for config in "${configs[@]}"; do runs+=("$config $seed"); done
    continue
  fi
  for token in ${TESTS}; do
    if [[ $token == native_* ]]; then config=native; else config=full; fi
    if [[ $token =~ ^(.+)_seed([0-9]+)$ ]]; then
      [[ ${BASH_REMATCH[2]} == "$seed" ]] && runs+=("$config $seed ${BASH_REMATCH[1]}")
    else
      runs+=("$config $seed $token")
    fi
  done
done

passed=0
failed=0
declare -A ran
for r in "${runs[@]}"; do
  read -r config seed t <<<"$r"
  log="$build/$config-seed$seed${t:+-$t}.log"
  "$build/obj_$config/tb_shoot" +seed=$seed ${t:++test=$t} $(cover_file "${log%.log}.$config.dat") >"$log" 2>&1
  grep -E "^(PASS|FAIL)|FAIL at|Assertion|%Error" "$log" |
    sed -E "s/^(PASS|FAIL) ([a-z0-9_]+)( |$)/\1 \2_seed$seed\3/; t; s/^/$config seed $seed: /"
  result=$(grep -E "^RESULT [0-9]+ passed, [0-9]+ failed$" "$log" | tail -1)
  # A run that stops on an assertion or a crash fails under its own name
  if [ -z "$result" ]; then
    name=${t:-$config}
    echo "FAIL ${name}_seed$seed ($config seed $seed: simulation ended without a result)"
    [[ -n $t ]] && ran[$t]=$((${ran[$t]:-0} + 1))
    failed=$((failed + 1))
    continue
  fi
  p=$(echo "$result" | awk '{print $2}')
  f=$(echo "$result" | awk '{print $4}')
  [[ -n $t ]] && ran[$t]=$((${ran[$t]:-0} + p + f))
  passed=$((passed + p))
  failed=$((failed + f))
done

for token in ${TESTS:-}; do
  t=$token
  [[ $token =~ ^(.+)_seed[0-9]+$ ]] && t=${BASH_REMATCH[1]}
  if [[ ${ran[$t]:-0} -eq 0 ]]; then
    echo "FAIL $token (no such test)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
