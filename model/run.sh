#!/usr/bin/env bash
# Check the protocol models with rumur. Fails on a missing tool, a build error,
# a violation in a clean run, or a rule removal that no longer breaks anything.
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
out="${1:-$here/../build/model}"
limit="${MODEL_TIMEOUT:-900}"
mkdir -p "$out"

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "run.sh: $tool not found (Debian package rumur, and a C compiler)" >&2
    exit 1
  fi
done

failed="$out/failed"
: >"$failed"

# run NAME MODEL EXPECT [CONST=VALUE ...]
# EXPECT is "pass", or an extended regular expression that the reported error or
# property must match.
run() {
  local name="$1" model="$2" expect="$3"
  shift 3
  local src="$out/$name.m"
  cp "$here/$model" "$src"
  local setting key value
  for setting in "$@"; do
    key="${setting%%=*}"
    value="${setting#*=}"
    if ! grep -Eq "^  $key +: [0-9]+;" "$src"; then
      echo "FAIL $name: constant $key not in $model" >&2
      echo "$name" >>"$failed"
      return
    fi
    sed -Ei "s/^(  $key +: )[0-9]+;/\1$value;/" "$src"
  done

  if ! rumur --quiet --deadlock-detection stuck --threads "${THREADS:-0}" --output "$out/$name.c" "$src" ||
    ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "FAIL $name: does not build" >&2
    echo "$name" >>"$failed"
    return
  fi

  local start end status=0
  start=$(date +%s)
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1 || status=$?
  end=$(date +%s)
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$out/$name.log" | tail -1 || true)

  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: no result within ${limit} s" >&2
    echo "$name" >>"$failed"
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
      echo "PASS $name: $states, $((end - start)) s"
    else
      echo "FAIL $name: see $out/$name.log" >&2
      echo "$name" >>"$failed"
    fi
  else
    local found
    found=$(grep -A3 'error trace for' "$out/$name.log" | sed -n '2,4p' | sed 's/^[[:space:]]*//' |
      grep -v '^$' | head -1 || true)
    if [ "$status" -ne 0 ] && echo "$found" | grep -Eq "$expect"; then
      echo "PASS $name: finds '$found', $states, $((end - start)) s"
    else
      echo "FAIL $name: expected \"$expect\", see $out/$name.log" >&2
      echo "$name" >>"$failed"
    fi
  fi
}

small=(NP=2 NWAY=1 MAXV=1 MAXERR=0 GIANT=0)
ecc=(NP=1 NWAY=2 MAXV=1 MAXERR=1 GIANT=0)
giant=(NP=2 NWAY=1 MAXV=1 MAXERR=0 GIANT=1)
giant_ecc=(NP=1 NWAY=1 MAXV=1 MAXERR=1 GIANT=1)
queue=(NP=2 NWAY=1 MAXV=1 MAXERR=0 GIANT=0 QUEUE=1 BCAST=0)
bound=(NP=1 NWAY=1 MAXV=1 MAXERR=0 GIANT=0 BOUND=1)
stream=(NP=1 NWAY=1 MAXV=1 MAXERR=0 GIANT=0 BOUND=1 OTHER=1 NOLEAF=1)
iommu=(NP=1 NWAY=1 MAXV=1 MAXERR=0 GIANT=0 QUEUE=1 BOUND=1 IOMMU=2)
slots_ports=(NP=2 NSL=1 NWAY=1 NV=3 NS=2)
slots_ways=(NP=1 NSL=1 NWAY=2 NV=3 NS=2)
slots_slices=(NP=2 NSL=2 NWAY=1 NV=2 NS=1)

# Any report of an old translation after a fence
stale='older than|old translation'

# Clean runs
run fence_base ist_fence.m pass "${small[@]}"
run fence_ecc ist_fence.m pass "${ecc[@]}"
run fence_giant ist_fence.m pass "${giant[@]}"
run fence_giant_ecc ist_fence.m pass "${giant_ecc[@]}"
run slice_pipe ist_slice_pipe.m pass
# The queue run has no broadcasts, because with them it took this run past five minutes
# on a loaded machine
run fence_queue ist_fence.m pass "${queue[@]}"
run fence_bound ist_fence.m pass "${bound[@]}"
run fence_stream ist_fence.m pass "${stream[@]}"
# IOMMU commands run with one port, because with two ports and queued local fences
# the run had not finished at 49 million states
run fence_iommu ist_fence.m pass "${iommu[@]}"
run slots_base ist_slots.m pass "${slots_ports[@]}"
run slots_ways ist_slots.m pass "${slots_ways[@]}"
run slots_slices ist_slots.m pass "${slots_slices[@]}"

# Each rule removed alone must break a property. These runs are small, so they build
# and run four at a time, each on one thread so that the first error found is always
# the same one. MODEL_JOBS lowers the four on a busy machine.
removal() {
  while [ "$(jobs -rp | wc -l)" -ge "${MODEL_JOBS:-4}" ]; do
    wait -n || true
  done
  THREADS=1 run "$@" &
}

removal fence_no_mark_restart ist_fence.m "$stale" \
  "${small[@]}" FIX_MARK_RESTART=0
removal fence_no_mark_nowc ist_fence.m "$stale" \
  "${small[@]}" FIX_MARK_NOWC=0
removal fence_no_local_nofill ist_fence.m "$stale" \
  "${small[@]}" FIX_LOCAL_NOFILL=0
removal fence_no_nofill_merge ist_fence.m "$stale" \
  "${small[@]}" FIX_NOFILL_MERGE=0
removal fence_no_fill_idle ist_fence.m "$stale" \
  "${small[@]}" FIX_FILL_IDLE=0
removal fence_no_port_mark ist_fence.m "$stale" \
  "${small[@]}" FIX_PORT_MARK=0
removal fence_no_port_nol1 ist_fence.m "$stale" \
  "${small[@]}" FIX_PORT_NOL1=0
removal fence_no_remark ist_fence.m "deadlock|can complete" \
  "${small[@]}" FIX_REMARK=0
removal fence_local_redo ist_fence.m "local fence (restarts a walk|reissues a probe)" \
  "${small[@]}" FIX_LOCAL_GENTLE=0
removal fence_late_join ist_fence.m "$stale" \
  "${small[@]}" FIX_JOIN_START=0
removal fence_merge_one_port ist_fence.m "$stale" \
  "${queue[@]}" FIX_MERGE_PORTS=0
removal fence_no_err_fence ist_fence.m "$stale" \
  "${ecc[@]}" FIX_ERR_FENCE=0
removal fence_no_scrub_cancel ist_fence.m "$stale" \
  "${ecc[@]}" FIX_SCRUB_CANCEL=0
removal fence_no_sweep_spare ist_fence.m "erases a fill" \
  "${small[@]}" FIX_SWEEP_SPARE=0
removal fence_drop_every_answer ist_fence.m "walks more than once" \
  "${bound[@]}" FIX_ANSWER_COUNT=0
removal fence_count_wraps ist_fence.m "$stale" \
  "${bound[@]}" FIX_COUNT_AGE=0
removal fence_stream_aged ist_fence.m "walks more than once" \
  "${stream[@]}" FIX_FRESH_COUNT=0
removal fence_iommu_early ist_fence.m "$stale" \
  "${iommu[@]}" FIX_IOMMU_PHASES=0
removal fence_iommu_uncounted ist_fence.m "$stale" \
  "${iommu[@]}" FIX_IOMMU_COUNT=0
removal fence_iommu_gentle ist_fence.m "$stale" \
  "${iommu[@]}" FIX_IOMMU_REDO=0
removal fence_iommu_priority ist_fence.m "waits behind" \
  "${iommu[@]}" FIX_TURNS=0
removal slice_no_sweep_spare ist_slice_pipe.m "erases a fill" \
  FIX_SWEEP_SPARE=0
removal slice_spare_any_write ist_slice_pipe.m "covered" \
  FIX_SPARE_FILL=0
removal slice_no_fence_nofill ist_slice_pipe.m "covered" \
  FIX_FENCE_NOFILL=0
removal slice_no_one_fill ist_slice_pipe.m "two usable words|one key differently" \
  FIX_ONE_FILL=0
removal slice_no_cancel_write ist_slice_pipe.m "changed after its read" \
  FIX_CANCEL_WRITE=0
removal slice_no_credit ist_slice_pipe.m "outcome queue full at S3" \
  FIX_CREDIT=0

# A slot that is freed while something still carries it, or an old fill under a live slot
slot_fault='another VMID|free slot|live slot'
removal slots_no_fill_check ist_slots.m "$slot_fault" \
  "${slots_ways[@]}" FIX_FILL_CHECK=0
removal slots_fill_live_only ist_slots.m "$slot_fault" \
  "${slots_ways[@]}" FIX_FILL_VMID=0
removal slots_no_fill_idle ist_slots.m "$slot_fault" \
  "${slots_ways[@]}" FIX_FILL_IDLE=0
removal slots_no_nofill ist_slots.m "$slot_fault" \
  "${slots_ways[@]}" FIX_NOFILL=0
removal slots_no_sweep ist_slots.m "$slot_fault" \
  "${slots_ways[@]}" FIX_SWEEP=0
removal slots_sweep_all ist_slots.m "$slot_fault" \
  "${slots_ways[@]}" FIX_SWEEP_MASK=0
removal slots_no_hold_no_live ist_slots.m "another VMID" \
  "${slots_ports[@]}" FIX_HOLD=0 FIX_PROBE_LIVE=0
removal slots_no_victim ist_slots.m "deadlock|can be answered" \
  "${slots_ways[@]}" FIX_VICTIM=0 FENCE=0

wait
echo "model: $SECONDS s wall"
if [ -s "$failed" ]; then
  echo "$(wc -l <"$failed") model run(s) failed" >&2
  exit 1
fi
echo "all model runs passed"
