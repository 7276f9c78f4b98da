#!/usr/bin/env bash
# Elaborate in Yosys and fail on latches, loops, undriven or multiply driven nets and initial values.
# read_slang turns an incomplete always_comb into a mux that feeds itself, which check reports as a loop.
# Usage: elab.sh <top> <build 0|1> <rows> <cols> [blackboxed module]
set -euo pipefail
top=$1
build=$2
rows=$3
cols=$4
blackbox=${5:-}
variant=okr_pkg::BuildDragonfly
[ "$build" = 1 ] && variant=okr_pkg::BuildClos
out=build/elab
mkdir -p "$out"
log="$out/${top}_${build}_${rows}x${cols}.log"
export TMPDIR=/tmp
slang_args="-D SYNTHESIS -f rtl/okr_common.f -f rtl/okr_router.f --top $top -G Build=$variant -G NumRows=$rows -G NumCols=$cols"
[ -n "$blackbox" ] && slang_args="--keep-hierarchy --blackboxed-module $blackbox $slang_args"
yosys -q -l "$log" -p "
read_slang $slang_args
hierarchy -check -top $top
proc
opt_clean
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
select -assert-none a:init
check -assert
" >/dev/null
grep -q "Found and reported 0 problems" "$log" || { echo "elab: check reported problems, see $log"; exit 1; }
echo "elab ok: $top Build=$build ${rows}x${cols}${blackbox:+ with $blackbox as a black box}"
