#!/usr/bin/env bash
# Layout of full-build units with the OpenROAD flow: syn/pnr.sh BUILD_DIR [UNIT...]
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
out=$(mkdir -p "$1" && cd "$1" && pwd)
shift
units=${*:-"ist_slice ist_mem ist_pmp ist_shoot ist_shoot_slots ist_ras ist_regs ist_core_port ist_router ist_walker ist_walk_cache"}

: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

# Full-build file list, with the macro view of the RAM wrapper
sources=""
while read -r file; do
  [ -z "$file" ] && continue
  if [ "$file" = ist_ram_sp.sv ]; then
    sources+=" $here/ist_ram_sp.sv"
  else
    sources+=" $root/rtl/$file"
  fi
done < "$root/rtl/ist_full.f"
export IST_SOURCES=$sources IST_ROOT=$root

# One unit at a time, because a layout of 60,000 cells takes 18 GB
status=0
for unit in $units; do
  start=$(date +%s)
  if UNIT=$unit make -C "$FLOW_HOME" DESIGN_CONFIG="$here/pnr/config.mk" \
      WORK_HOME="$out/$unit" > "$out/$unit.log" 2>&1; then
    echo "pnr: $unit done in $(($(date +%s) - start)) s"
  else
    echo "pnr: $unit FAILED in $(($(date +%s) - start)) s (see $out/$unit.log)"
    status=1
  fi
done
exit $status
