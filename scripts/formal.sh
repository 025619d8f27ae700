#!/usr/bin/env bash
# =============================================================================
# formal.sh : run the SymbiYosys proofs and report each one
# =============================================================================
set -uo pipefail

export TMPDIR=/tmp
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=${FORMAL_JOBS:-4}
limit=${FORMAL_TIMEOUT:-600}

# Proof list: name, sby file, task, method, depth
proofs=(
  "csb_wmo   csb.sby   wmo       pdr         -"
  "csb_tso   csb.sby   tso       pdr         -"
  "bound_wmo csb.sby   bound_wmo k-induction 3"
  "bound_tso csb.sby   bound_tso k-induction 3"
  "sq        sq.sby    prove     k-induction 3"
  "sq_bound  sq.sby    bound     k-induction 3"
  "lq        lq.sby    prove     k-induction 3"
  "lq_bound  lq.sby    bound     k-induction 3"
  "lq_wait   lq.sby    wait      k-induction 3"
  "lq_pipe   lq.sby    pipe      k-induction 8"
  "order_wmo order.sby bound     pdr         -"
  "order_tso order.sby bound_tso pdr         -"
  "fwd       fwd.sby   prove     k-induction 6"
  "sq_cover  sq.sby    cover     cover       24"
  "lq_cover  lq.sby    cover     cover       20"
  "ord_cover order.sby cover     cover       20"
)

# A missing tool fails the run
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    exit 1
  fi
done

run_one() {
  local name=$1 file=$2 task=$3
  local start end status
  start=$(date +%s)
  (cd "$root/formal" && timeout "$limit" sby -f -d "$out/$name" "$file" "$task" \
    > "$out/$name.log" 2>&1)
  end=$(date +%s)
  status=$(grep -oE 'DONE \((PASS|FAIL|UNKNOWN|TIMEOUT|ERROR)' "$out/$name.log" | tail -n 1 | cut -d'(' -f2)
  echo "${status:-TIMEOUT} $((end - start))" > "$out/$name.result"
}

# Both builds elaborate at the proof sizes, with the SSIT RAMs built from
# flops (an ASAP7 macro would be an unknown module here)
elab_small() {
  local start end status=PASS
  start=$(date +%s)
  for build in RVWMO RVTSO; do
    (cd "$root" && yosys -q -l "$out/elab_$build.log" -p "
      read_slang -D SYNTHESIS $(grep -o -- '-D HW_LSU_[A-Z_]*=[0-9]*' "$root/formal/fwd.sby" | tr '\n' ' ') \
        -f rtl/hw_lsu.f --top hw_lsu -G MemModel=hw_lsu_pkg::MM_$build
      hierarchy -check -top hw_lsu
      proc
      flatten
      select -assert-none t:fakeram7_2048x39
      select -assert-any t:\$memwr_v2
      check -assert -noinit
    " > /dev/null 2>&1) || status=FAIL
  done
  end=$(date +%s)
  echo "$status $((end - start))" > "$out/elab.result"
}

export -f run_one
export root out limit

rm -f "$out"/*.result
elab_small
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one $0 $1 $2'

fail=0
printf '%-10s %-8s %-12s %-6s %s\n' proof result method depth time
for line in "elab - - yosys -" "${proofs[@]}"; do
  read -r name file task method depth <<< "$line"
  read -r status secs < "$out/$name.result" 2> /dev/null || { status=MISSING; secs=0; }
  printf '%-10s %-8s %-12s %-6s %ss\n' "$name" "$status" "$method" "$depth" "$secs"
  [ "$status" = PASS ] || fail=1
done
exit $fail
