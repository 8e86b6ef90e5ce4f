#!/usr/bin/env bash
# Runs the unit and top-level suites in parallel and sums their results.
# A failing run listed in dv/known_failures.txt is excused only when it failed the one
# check that its line names. SKIP_RUN=1 judges the suite logs of an earlier run again.
set -uo pipefail
build=${1:-build}
which=${2:-all}
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build/test-logs"
logs=$(cd "$build/test-logs" && pwd)

# COVERAGE=1 (make coverage) builds every suite instrumented in a folder of its own under
# the build folder, so that the plain builds stay as they are
suite_root=$root/build
if [[ ${COVERAGE:-0} == 1 ]]; then
  suite_root=$(cd "$build" && pwd)
fi
export COVERAGE=${COVERAGE:-0}

# The top-level suites take longest, so they start first
suites=()
if [[ $which == all || $which == top ]]; then
  suites+=("$root/dv/run_top.sh" "$root/dv/run_top_full.sh")
fi
# Then the unit suites with the longest builds, then the rest
if [[ $which == all || $which == unit ]]; then
  long_units=(walker walk_cache router slice)
  for u in "${long_units[@]}"; do
    [[ -x $root/dv/unit/$u/run.sh ]] && suites+=("$root/dv/unit/$u/run.sh")
  done
  for s in "$root"/dv/unit/*/run.sh; do
    u=$(basename "$(dirname "$s")")
    [[ " ${long_units[*]} " == *" $u "* ]] || suites+=("$s")
  done
  suites+=("$root/dv/xcheck/run.sh")
fi
if [[ ${#suites[@]} -eq 0 ]]; then
  echo "test: no suites found"
  echo "0 passed, 1 failed"
  exit 1
fi

# Top-level and unit builds need up to 5 GB each, so at most four run at once, and
# SUITE_JOBS lowers that on a shared machine. Each suite runs from the top folder with the
# RTL named by a relative path, as a mutant run does, so that the mutant builds get the
# unchanged objects of these builds from ccache.
jobs=$(( $(nproc) < 4 ? $(nproc) : 4 ))
jobs=${SUITE_JOBS:-$jobs}
[[ ${SKIP_RUN:-0} == 1 ]] || printf '%s\n' "${suites[@]}" | xargs -P "$jobs" -I{} bash -c '
  s={}
  name=$(basename "$(dirname "$s")")
  [[ $s == */run_top.sh ]] && name=top
  [[ $s == */run_top_full.sh ]] && name=top_full
  TIMEFORMAT="%R %U %S"
  cd "'"$root"'" || exit 1
  [[ $COVERAGE == 1 ]] && export BUILD_DIR="'"$suite_root"'/$name"
  { time RTL_DIR=rtl "$s" > "'"$logs"'/$name.log" 2>&1; } 2> "'"$logs"'/$name.time"
  echo $? > "'"$logs"'/$name.rc"
  # A coverage run needs only the data files once its suite has ended, and the objects of
  # every instrumented build together would take several GB of disk
  [[ $COVERAGE == 1 ]] && find "$BUILD_DIR" \( -name "*.o" -o -name "*.a" \) -delete 2>/dev/null
  true
'

# Each line is suite:test:seed and the tag of the one check that the run may fail
declare -A known=()
while read -r run tag _; do
  [[ -n $run && $run != \#* ]] && known[$run]=$tag
done < <(cat "$root/dv/known_failures.txt" 2>/dev/null)

# The log must end with the run's FAIL result, and its error count must equal the number
# of CHECK-FAIL lines, all with the listed tag. Only Verilator's closing lines ("- ") and
# the fence statistics that the testbench prints at $finish may follow the result.
excused() {
  local suite=$1 test=$2 seed=$3 tag=$4 log result last lines bench_test
  case $suite in
    top) log=${TOP_LOGS:-$suite_root/top/logs}/${test}_$seed.log ;;
    top_full) log=${TOP_FULL_LOGS:-$suite_root/top_full/logs}/${test}_$seed.log ;;
    walker) log=${WALKER_LOGS:-$suite_root/walker}/${test}_seed$seed.log ;;
    *) return 1 ;;
  esac
  result="^RESULT $test seed $seed FAIL \(([0-9]+) errors\)"
  # A walker run is named config_test or config_ad_test, and its result line names the test
  bench_test=${test#*_}
  [[ $suite == walker ]] && result="^FAIL ${bench_test#ad_} seed $seed \(([0-9]+) errors"
  last=$(grep -v -e '^- ' -e '^shoot stats: ' -e '^\s*$' "$log" 2>/dev/null | tail -n 1)
  [[ $last =~ $result ]] || return 1
  lines=$(grep -c '^CHECK-FAIL ' "$log")
  (( lines > 0 && lines == BASH_REMATCH[1] && lines == $(grep -c "^CHECK-FAIL $tag: " "$log") ))
}

total_pass=0
total_fail=0
total_known=0
status=0
for s in "${suites[@]}"; do
  name=$(basename "$(dirname "$s")")
  [[ $s == */run_top.sh ]] && name=top
  [[ $s == */run_top_full.sh ]] && name=top_full
  log="$logs/$name.log"
  rc=$(cat "$logs/$name.rc" 2>/dev/null || echo 99)
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ -z $summary ]]; then
    echo "suite $name: no result line (exit $rc), see $log"
    tail -n 20 "$log"
    total_fail=$((total_fail + 1))
    status=1
    continue
  fi
  pass=$(echo "$summary" | awk '{print $1}')
  fail=$(echo "$summary" | awk '{print $3}')
  unexpected=0
  while read -r t; do
    [[ -z $t ]] && continue
    # The walker suite names a run test_seedN, the top-level suites test:seed
    [[ $t =~ ^(.*)_seed([0-9]+)$ ]] && t=${BASH_REMATCH[1]}:${BASH_REMATCH[2]}
    tag=${known[$name:$t]:-}
    if [[ -n $tag ]] && excused "$name" "${t%%:*}" "${t##*:}" "$tag"; then
      echo "suite $name: known failure $t ($tag)"
      total_known=$((total_known + 1))
    else
      echo "suite $name: FAIL $t${tag:+ (listed for $tag, failed otherwise)}"
      unexpected=$((unexpected + 1))
    fi
  done < <(grep -E '^FAIL[: ]' "$log" | sed -E 's/^FAIL[: ]+//' | awk '{print $1}' | sort -u)
  while read -r t; do
    [[ -n ${known[$name:$t]:-} ]] && echo "suite $name: listed run $t passed"
  done < <(grep -E '^PASS ' "$log" | awk '{print $2}' | sed -E 's/_seed([0-9]+)$/:\1/')
  if (( fail > 0 && unexpected == 0 && $(grep -cE '^FAIL[: ]' "$log") == 0 )); then
    unexpected=$fail
  fi
  if (( rc != 0 && unexpected == 0 && fail == 0 )); then
    echo "suite $name: exit $rc with no failing test named"
    unexpected=1
  fi
  echo "suite $name: $summary"
  if read -r wall user sys 2>/dev/null < "$logs/$name.time"; then
    echo "suite $name: ${wall%.*} s wall, $(awk -v u="$user" -v s="$sys" 'BEGIN {printf "%d", u + s}') s CPU"
  fi
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + unexpected))
  (( unexpected > 0 )) && status=1
done

# Wall and CPU time of the whole target, children included
times > "$logs/times"
cpu=$(tail -n 1 "$logs/times" | awk '{t = 0; for (i = 1; i <= NF; i++) {split($i, p, "m"); t += p[1] * 60 + p[2]} printf "%d", t}')
echo "test: $SECONDS s wall, $cpu s CPU"
echo "known failures (listed in the README): $total_known"
echo "$total_pass passed, $total_fail failed"
exit $status
