#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration check of one build
# =============================================================================
set -euo pipefail

build=$1
out=$2/$build
mkdir -p "$out"
model=0
[ "$build" = RVTSO ] && model=1

# Latches, combinational loops, undriven and multiply driven nets fail the run
yosys -q -l "$out/elab.log" -p "
  read_slang -D SYNTHESIS -f rtl/hw_lsu.f --top hw_lsu -G MemModel=$model
  hierarchy -check -top hw_lsu
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  check -assert -noinit
  stat -width
" >/dev/null
grep -E "Number of cells" "$out/elab.log" | tail -1 | sed "s/^/$build elab: /"
