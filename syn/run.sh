#!/usr/bin/env bash
# Synthesize and time each unit at its default sizes: [SYN_BUILD=full] syn/run.sh BUILD_DIR [UNIT...]
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
out=$(mkdir -p "$1" && cd "$1" && pwd)
shift
all_units="ist_core_port ist_router ist_slice ist_walker ist_walk_cache ist_mem ist_pmp ist_shoot ist_ras ist_regs"
units=${*:-$all_units}
jobs_max=${SYNTH_JOBS:-2}
build=${SYN_BUILD:-native}
case $build in
  native | full) ;;
  *)
    echo "SYN_BUILD must be native or full" >&2
    exit 2
    ;;
esac

: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm
export CLOCK_PS=${CLOCK_PS:-2500}
export FLOW_HOME

# Slow-corner RVT libraries and the slice macros, unpacked once
platform=$FLOW_HOME/platforms/asap7/lib/NLDM
export LIB_DIR=$out/lib
if [ ! -f "$LIB_DIR/.done" ]; then
  mkdir -p "$LIB_DIR"
  for kind in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
    gunzip -c "$platform/asap7sc7p5t_$kind.lib.gz" > "$LIB_DIR/asap7sc7p5t_$kind.lib"
  done
  cp "$platform/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$platform"/fakeram_256x64.lib \
    "$platform"/fakeram_256x128.lib "$platform"/fakeram7_256x256.lib "$LIB_DIR"
  touch "$LIB_DIR/.done"
fi

# File list of the chosen build, with the macro view of the RAM wrapper
rtl=${RTL_DIR:-$root/rtl}
sources=""
while read -r file; do
  [ -z "$file" ] && continue
  if [ "$file" = ist_ram_sp.sv ]; then
    sources+=" $here/ist_ram_sp.sv"
  else
    sources+=" $rtl/$file"
  fi
done < "$rtl/ist_$build.f"
export SOURCES=$sources

run_unit() {
  export UNIT=$1 OUT_DIR=$out/$1
  mkdir -p "$OUT_DIR"
  if yosys -q -l "$OUT_DIR/yosys.log" -c "$here/synth.tcl" > /dev/null &&
     sta -no_init -exit "$here/sta.tcl" > "$OUT_DIR/sta.log" 2>&1; then
    echo "synth: $UNIT done"
  else
    echo "synth: $UNIT FAILED (see $OUT_DIR)"
    return 1
  fi
}

# Two runs at a time, to leave memory for the rest of the machine
status=0
for unit in $units; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n || status=1
  done
  run_unit "$unit" &
done
while [ "$(jobs -rp | wc -l)" -gt 0 ]; do
  wait -n || status=1
done

python3 "$here/report.py" "$out" $all_units > "$out/report.md"
cat "$out/report.md"
exit $status
