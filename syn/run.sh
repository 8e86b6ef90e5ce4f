#!/usr/bin/env bash
# Synthesize and time the units and the top at default sizes: [SYN_BUILD=full] syn/run.sh BUILD_DIR [UNIT...|ist_top]
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
out=$(mkdir -p "$1" && cd "$1" && pwd)
shift
build=${SYN_BUILD:-native}
case $build in
  native) all_units="ist_core_port ist_router ist_slice ist_walker ist_walk_cache ist_mem ist_pmp ist_shoot ist_ras ist_regs" ;;
  full) all_units="ist_core_port ist_router ist_slice ist_walker ist_walk_cache ist_mem ist_pmp ist_shoot ist_shoot_slots ist_ras ist_regs" ;;
  *)
    echo "SYN_BUILD must be native or full" >&2
    exit 2
    ;;
esac
jobs_max=${SYNTH_JOBS:-2}

: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm
export FLOW_HOME

# One SDC for synthesis and layout, and the slack that we keep before placement
export SDC_FILE=$here/ist.sdc
CLOCK_PS=$(awk '$1 == "set" && $2 == "clock_period" { print $3 }' "$SDC_FILE")
export CLOCK_PS
export SLACK_MARGIN_PS=375
# The latest input delay of the SDC, which the mapper's delay target leaves out
INPUT_DELAY_PS=$(awk '$1 == "set_input_delay" && $2 == "-max" { print $3 }' "$SDC_FILE")
[ -n "$INPUT_DELAY_PS" ] || { echo "no maximum input delay in $SDC_FILE" >&2; exit 1; }
export INPUT_DELAY_PS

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

# Sizes of the build, for the error sources that the top gives RAS
size() {
  awk -v name="$1" '$1 == "localparam" && $3 == name { sub(";", "", $5); print $5 }' "$rtl/ist_cfg_${build}_pkg.sv"
}
num_cores=$(size NUM_CORES)
num_slices=$(size NUM_SLICES)

# Each run in its own folder, named after the module that it writes
run_module() {
  local module=$1 unit=$1
  export UNIT=$unit MODULE=$module OUT_DIR=$out/$module SYN_PARAMS=""
  case $module in
    # The top gives RAS two error sources per port, one per slice and four more
    ist_ras) SYN_PARAMS="-G NUM_ERR_SRC=$((2 * num_cores + num_slices + 4))" ;;
    # The top flat at the reduced sizes of make elab, with the behavioral RAM wrapper as a
    # black box, because no macro is 16 words deep
    ist_top_small)
      UNIT=ist_top SYN_PARAMS=${SMALL_PARAMS:?SMALL_PARAMS names the reduced sizes}
      local ram_syn=$here/ist_ram_sp.sv ram_rtl=$rtl/ist_ram_sp.sv
      export BLACKBOX=ist_ram_sp SOURCES=${SOURCES/"$ram_syn"/"$ram_rtl"}
      ;;
  esac
  if [ "$unit" = ist_top ]; then
    export KEEP_UNITS=$all_units
  else
    unset KEEP_UNITS
  fi
  rm -rf "$OUT_DIR"
  mkdir -p "$OUT_DIR"
  if /usr/bin/time -v -o "$OUT_DIR/yosys_time.txt" \
       yosys -q -l "$OUT_DIR/yosys.log" -c "$here/synth.tcl" > /dev/null &&
     /usr/bin/time -v -o "$OUT_DIR/sta_time.txt" \
       sta -no_init -exit "$here/sta.tcl" > "$OUT_DIR/sta.log" 2>&1; then
    echo "synth: $build $module done"
  else
    echo "synth: $build $module FAILED (see $OUT_DIR)"
    return 1
  fi
}

# Every unit once, as the top links one netlist of each unit into all of its instances.
# With no unit named, the top follows the units.
if [ $# -eq 0 ]; then
  modules="$all_units ist_top"
else
  modules="$*"
fi

# A few runs at a time, and the top alone once they are done
status=0
start=$(date +%s)
for module in $modules; do
  limit=$((jobs_max - 1))
  [ "$module" = ist_top ] && limit=0
  while [ "$(jobs -rp | wc -l)" -gt "$limit" ]; do
    wait -n || status=1
  done
  run_module "$module" &
done
while [ "$(jobs -rp | wc -l)" -gt 0 ]; do
  wait -n || status=1
done

python3 "$here/report.py" "$out" "$SLACK_MARGIN_PS" $modules > "$out/report.md" || status=1
echo "Wall time of the whole run: $((($(date +%s) - start) / 60)) min." >> "$out/report.md"
cat "$out/report.md"
exit $status
