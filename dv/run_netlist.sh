#!/usr/bin/env bash
# Netlist tests at reduced sizes: dv/run_netlist.sh BUILD_DIR native|full -G NAME=VALUE ...
# Synthesizes ist_top onto ASAP7 cells, runs one top-level test on the netlist in Verilator
# and starts it from X in Icarus. TEST (smoke:1) picks the test, BUILD_JOBS bounds the
# Verilator build (2). Each step prints its wall time and peak memory.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=$2
out=$(mkdir -p "$1/$build" && cd "$1/$build" && pwd)
shift 2
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
export FLOW_HOME
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
test=${TEST:-smoke:1}
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

case $build in
  native | full) ;;
  *)
    echo "the build must be native or full" >&2
    exit 2
    ;;
esac

# Configuration package at the reduced sizes
pkg=$out/ist_cfg_pkg.sv
cp "$root/rtl/ist_cfg_${build}_pkg.sv" "$pkg"
cores=8
while [ $# -gt 0 ]; do
  [ "$1" = -G ] && shift
  name=${1%%=*}
  value=${1#*=}
  sed -i "s/^\( *localparam int $name = \)[0-9]*;/\1$value;/" "$pkg"
  if ! grep -q "^ *localparam int $name = $value;" "$pkg"; then
    echo "netlist: no size $name in the configuration package" >&2
    exit 2
  fi
  [ "$name" = NUM_CORES ] && cores=$value
  shift
done

sources=$pkg
while read -r file; do
  case $file in
    "" | ist_cfg_*) ;;
    *) sources+=" $root/rtl/$file" ;;
  esac
done < "$root/rtl/ist_$build.f"

status=0
result() {
  echo "$1 $2"
  [ "$1" = PASS ] || status=1
}

# Wall time and peak memory of a step, where GNU time is installed
usage=$out/usage.txt
measured() {
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -f "%e s, peak %M kB" -o "$usage" "$@"
  else
    echo "not measured" > "$usage"
    "$@"
  fi
}

# Synthesis
if SOURCES=$sources OUT_DIR=$out measured yosys -q -l "$out/yosys.log" -c "$root/syn/netlist.tcl" > /dev/null; then
  echo "netlist: $(awk '/ cells$/ {print $1; exit}' "$out/stat.txt") cells, synthesized in $(cat "$usage")"
else
  result FAIL "netlist synthesis (see $out/yosys.log)"
  result FAIL "netlist $test"
  result FAIL "netlist from X"
  exit 1
fi

packages=("$pkg" "$root/rtl/ist_pkg.sv" "$root/rtl/ist_regs_pkg.sv" "$root/rtl/ist_slice_pkg.sv"
  "$root/rtl/ist_walker_pkg.sv")

# The top-level testbench and its scoreboard on the simulation view of the netlist. The C++
# is compiled after Verilator exits rather than under --binary, so the two peaks do not add.
tb=$out/top
mkdir -p "$tb"
if OUT_DIR=$out RAM_MODEL=$root/rtl/ist_ram_sp.sv measured yosys -q -l "$out/yosys_sim.log" \
  -c "$root/syn/netlist_sim.tcl" > /dev/null; then
  echo "netlist: simulation view written in $(cat "$usage")"
  measured verilator --cc --exe --main --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint \
    -Wno-style --x-assign unique --x-initial unique --output-split 10000 \
    --output-split-cfuncs 2000 -I"$root/dv/tb" -CFLAGS "-I$root/dv/model" +define+IST_NETLIST \
    --top-module ist_tb_top -Mdir "$tb" -o Vist_tb_top "${packages[@]}" "$root/rtl/ist_ram_sp.sv" \
    "$out/ist_top_sim.v" "$root/dv/tb/ist_top_netlist.sv" "$root/dv/tb/ist_tb_pkg.sv" \
    "$root/dv/tb/ist_tb_core.sv" "$root/dv/tb/ist_tb_axi.sv" "$root/dv/tb/ist_tb_apb.sv" "$root/dv/tb/ist_tb_iommu.sv" \
    "$root/dv/tb/ist_tb_top.sv" "$root/dv/model/ist_model.c" > "$tb/build.log" 2>&1
  built=$?
  echo "netlist: Verilator ran in $(cat "$usage")"
else
  echo "netlist: no simulation view (see $out/yosys_sim.log)"
  built=1
fi
if [ $built = 0 ] &&
  measured make -C "$tb" -f Vist_tb_top.mk -j "${BUILD_JOBS:-2}" OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
    >> "$tb/build.log" 2>&1; then
  echo "netlist: testbench compiled in $(cat "$usage")"
  name=${test%%:*}
  seed=${test##*:}
  measured timeout "${TIMEOUT:-3600}" "$tb/Vist_tb_top" +test="$name" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > "$tb/${name}_$seed.log" 2>&1
  if grep -q "^RESULT $name seed $seed PASS" "$tb/${name}_$seed.log"; then
    result PASS "netlist $test ($(grep -m1 '^responses' "$tb/${name}_$seed.log"), $(cat "$usage"))"
  else
    result FAIL "netlist $test (see $tb/${name}_$seed.log)"
  fi
else
  result FAIL "netlist $test (build failed, see $tb/build.log)"
fi

# Icarus from X, with every flop and RAM word unknown until reset and initialization
xdir=$out/x
mkdir -p "$xdir"
rm -f "$xdir/run.log"
models=("$root/rtl/ist_ram_sp.sv" "$cells"/*RVT*.v "$cells/empty.v")
if measured iverilog -g2012 -o "$xdir/netlist_x.vvp" -s ist_tb_netlist_x -P "ist_tb_netlist_x.NUM_CORES=$cores" \
  "$root/dv/tb/ist_tb_netlist_x.sv" "$out/ist_top_gate.v" "${models[@]}" > "$xdir/build.log" 2>&1; then
  echo "netlist: Icarus compiled in $(cat "$usage")"
  measured timeout "${TIMEOUT:-3600}" vvp -n "$xdir/netlist_x.vvp" > "$xdir/run.log" 2>&1
fi
if grep -q "^RESULT netlist_x PASS" "$xdir/run.log" 2> /dev/null; then
  result PASS "netlist from X ($(grep -h '^RESULT' "$xdir/run.log" | cut -d' ' -f4-), $(cat "$usage"))"
else
  result FAIL "netlist from X (see $xdir)"
fi
exit $status
