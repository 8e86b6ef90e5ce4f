#!/usr/bin/env bash
# Register file, RAS and broadcast queue unit tests
set -u
root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${BUILD_DIR:-$root/build/regs}"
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
common=(
  "$rtl/ist_cfg_native_pkg.sv"
  "$rtl/ist_pkg.sv"
  "$rtl/ist_regs_pkg.sv"
  "$rtl/ist_regs.sv"
)
benches=(tb_regs tb_regs_bcast)
declare -A extra=(
  [tb_regs]="$rtl/ist_ras.sv"
  [tb_regs_bcast]="$rtl/ist_fifo.sv $rtl/ist_rr_arb.sv $rtl/ist_shoot_iommu.sv $rtl/ist_shoot.sv"
)

# TESTS names tests or runs as they are reported (counters, counters_seed2), and each of
# them runs alone. A bench is built only when it has one of them.
passed=0
failed=0
declare -A ran
for tb in "${benches[@]}"; do
  runs=()
  for seed in 1 2 3; do
    if [[ -z ${TESTS:-} ]]; then
      runs+=("$seed")
      continue
    fi
    for token in ${TESTS}; do
      t=$token
      [[ $token =~ ^(.+)_seed([0-9]+)$ ]] && t=${BASH_REMATCH[1]}
      [[ $token =~ _seed([0-9]+)$ && ${BASH_REMATCH[1]} != "$seed" ]] && continue
      grep -q "\"$t\":" "$root/dv/unit/regs/$tb.sv" && runs+=("$seed $t")
    done
  done
  [[ ${#runs[@]} -eq 0 ]] && continue

  read -r -a sources <<<"${extra[$tb]}"
  if ! verilator --binary --timing --assert -j 4 --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Wno-fatal -Wno-lint -Wno-style "${cover[@]}" \
    --top-module "$tb" -Mdir "$build/$tb" -o "$tb" "${common[@]}" "${sources[@]}" "$root/dv/unit/regs/$tb.sv" \
    >"$build/$tb.build.log" 2>&1; then
    cat "$build/$tb.build.log"
    echo "BUILD FAILED"
    failed=$((failed + 1))
    continue
  fi

  for r in "${runs[@]}"; do
    read -r seed t <<<"$r"
    log="$build/$tb.seed$seed${t:+-$t}.log"
    "$build/$tb/$tb" +seed=$seed ${t:++test=$t} $(cover_file "${log%.log}.native.dat") >"$log" 2>&1
    grep -E "^(PASS|FAIL)|FAIL at|Assertion|%Error" "$log" |
      sed -E "s/^(PASS|FAIL) ([a-z0-9_]+)( |$)/\1 \2_seed$seed\3/; t; s/^/$tb seed $seed: /"
    result=$(grep -E "^RESULT [0-9]+ passed, [0-9]+ failed$" "$log" | tail -1)
    if [ -z "$result" ]; then
      echo "$tb seed $seed: simulation ended without a result"
      failed=$((failed + 1))
      continue
    fi
    p=$(echo "$result" | awk '{print $2}')
    f=$(echo "$result" | awk '{print $4}')
    [[ -n $t ]] && ran[$t]=$((${ran[$t]:-0} + p + f))
    passed=$((passed + p))
    failed=$((failed + f))
  done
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
