#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration check of one build
# =============================================================================
set -euo pipefail

build=$1
out=$2/$build
mkdir -p "$out"

# Latches, combinational loops, undriven and multiply driven nets fail the run
yosys -q -l "$out/elab.log" -p "
  read_slang -D SYNTHESIS -f rtl/hw_lsu.f --top hw_lsu -G MemModel=hw_lsu_pkg::MM_$build
  hierarchy -check -top hw_lsu
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  check -assert -noinit
  stat
" >/dev/null
awk '/^ +[0-9]+ cells$/ { cells = $1 } END { print "'"$build"' elab: " cells " cells, no latch, loop, undriven or multiply driven net" }' "$out/elab.log"
