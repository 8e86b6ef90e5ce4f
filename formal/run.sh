#!/usr/bin/env bash
# Runs every SymbiYosys task of formal/ one at a time, then the Verilator run of the same properties
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-$root/build/formal}
mkdir -p "$build"
build=$(cd "$build" && pwd)
export TMPDIR=/tmp

pass=0
fail=0

# Proofs. A task passes only on PASS, so a time-out, an undecided proof or an error fails it.
for sby_file in "$root"/formal/*.sby; do
  name=$(basename "$sby_file" .sby)
  for task in $(sby --dumptasks "$sby_file"); do
    log=$build/${name}_$task.log
    start=$SECONDS
    (cd "$root/formal" && sby -f --prefix "$build/$name" "$sby_file" "$task") >"$log" 2>&1
    result=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -d'(' -f2)
    cpu=$(grep -o 'Elapsed process time .*(\([0-9]*\))' "$log" | tail -n 1 | grep -o '([0-9]*)$' | tr -d '()')
    if [[ $result == PASS ]]; then
      echo "PASS $name $task ($((SECONDS - start)) s, ${cpu:-?} s CPU)"
      pass=$((pass + 1))
    else
      echo "FAIL $name $task (${result:-no result}, $((SECONDS - start)) s, see $log)"
      grep -E 'failed assertion|Unreached cover|ERROR' "$log" | head -n 5
      fail=$((fail + 1))
    fi
  done
done

# The same properties as concurrent assertions under random stimulus. The run goes on past
# a failed assertion, so that the log lists every one that fails.
obj=$build/obj
start=$SECONDS
if verilator --binary --timing --assert -j 0 -Wno-fatal --top-module tb_props \
  -Mdir "$obj" \
  "$root/rtl/ist_cfg_full_pkg.sv" "$root/rtl/ist_pkg.sv" "$root/rtl/ist_fifo.sv" "$root/rtl/ist_rr_arb.sv" \
  "$root/rtl/ist_mem.sv" "$root/rtl/ist_shoot_slots.sv" "$root/rtl/ist_core_port_missq.sv" \
  "$root/rtl/ist_ecc_syn.sv" "$root/rtl/ist_ecc_enc.sv" "$root/rtl/ist_ecc_dec.sv" \
  "$root/rtl/ist_regs_pkg.sv" "$root/rtl/ist_shoot_iommu.sv" "$root/rtl/ist_shoot.sv" "$root/rtl/ist_regs.sv" "$root/formal/ist_shoot_packed.sv" "$root/rtl/ist_plru.sv" \
  "$root"/formal/ist_*_props.sv "$root/formal/tb_props.sv" \
  >"$build/verilator-build.log" 2>&1; then
  "$obj/Vtb_props" +verilator+error+limit+100000 >"$build/verilator-run.log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q '^PASS props' "$build/verilator-run.log" && ! grep -q '%Error' "$build/verilator-run.log"; then
    echo "PASS verilator props ($((SECONDS - start)) s)"
    pass=$((pass + 1))
  else
    echo "FAIL verilator props (exit $rc, see $build/verilator-run.log)"
    grep -o 'Assertion failed in [^:]*' "$build/verilator-run.log" | sed 's/\[[0-9]*\]//g' | sort | uniq -c
    grep -E '^FAIL' "$build/verilator-run.log"
    fail=$((fail + 1))
  fi
else
  echo "FAIL verilator props: build failed, see $build/verilator-build.log"
  fail=$((fail + 1))
fi

echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
