#!/usr/bin/env bash
# Yosys elaboration check: no latch, combinational loop, undriven or multiply driven net
set -euo pipefail
flist=$1
top=$2
out=$3
shift 3
params="$*"
mkdir -p "$out"
export TMPDIR=/tmp
yosys -q -l "$out/elab.log" -p "
  read_slang --ignore-assertions -F $flist --top $top $params;
  hierarchy -check -top $top;
  proc;
  flatten;
  opt_clean;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  check -assert
" >/dev/null
echo "elab: $top ${params:+($params) }passed (no latch, loop, undriven or multiply driven net)"
