#!/usr/bin/env bash
# Runs eqy scripts with rtl/ of an older commit as gold/ and the working rtl/ as gate/
set -uo pipefail
if [[ $# -lt 3 ]]; then
  echo "usage: $0 COMMIT BUILD_DIR SCRIPT.eqy..." >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/.." && pwd)
commit=$1
build=$2
shift 2
mkdir -p "$build"
build=$(cd "$build" && pwd)

rm -rf "$build/gold"
mkdir "$build/gold"
if ! git -C "$root" archive "$commit" rtl | tar -x -C "$build/gold" --strip-components=1; then
  echo "FAIL cannot read rtl/ of $commit"
  exit 1
fi
ln -sfn "$root/rtl" "$build/gate"

status=0
for script in "$@"; do
  name=$(basename "$script" .eqy)
  (cd "$build" && TMPDIR=/tmp eqy -f -j "${EQY_JOBS:-2}" -d "$name" "$root/$script") >"$build/$name.log" 2>&1
  if grep -q "DONE (PASS, rc=0)" "$build/$name.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name, see $build/$name.log"
    status=1
  fi
done
exit $status
