#!/usr/bin/env bash
# =============================================================================
# mutants.sh : draw and run the RTL mutant table
# =============================================================================
# Usage: mutants.sh draw N SEED [UNIT [CLASS]]
#                                  add N rows (half control, half data) to the table,
#                                  drawn from one unit's lines when UNIT is given,
#                                  and all of one class when CLASS is given
#        mutants.sh run BUILD_DIR MODEL_DIR [ID...]
#                                  run every row whose unit is listed in ci_units.txt,
#                                  except the rows in pending.txt, seeding each build
#                                  with the product model of MODEL_DIR, or only the
#                                  rows named by ID
#        mutants.sh prove BUILD_DIR ID
#                                  prove with eqy that row ID changes no logic of its
#                                  module on either build and at either size
set -euo pipefail

table=dv/mutants/mutants.tsv
ci_units=dv/mutants/ci_units.txt
waivers=dv/mutants/waivers.txt
pending=dv/mutants/pending.txt
operators=('==@!=' '!=@==' '&&@||' '\|\|@\&\&' ' \+ @ - ' "1'b1@1'b0" "1'b0@1'b1" ' >= @ > ' ' < @ <= ' '~@')

# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------

candidates() {
  find rtl -name '*.sv' ! -name 'hw_lsu_pkg.sv' | sort | while read -r file; do
    awk -v file="$file" '
      /\/\/ Assertions|ifndef SYNTHESIS/ { checker = 1 }
      /`endif/ { checker = 0 }
      checker { next }

      # The lines that continue an assertion or cover macro plant nothing in the design
      /`HW_(ASSERT|COVER)/ { depth = gsub(/\(/, "(") - gsub(/\)/, ")"); next }
      depth > 0 { depth += gsub(/\(/, "(") - gsub(/\)/, ")"); next }

      /^[ \t]*\/\// || /HW_ASSERT|HW_COVER|localparam|typedef|input |output |parameter|for \(/ { next }
      /_q[ \t]*<=[ \t]*('\''0|1'\''b[01]);/ { next }
      /(==|!=|&&|\|\||[^<] \+ |1'\''b[01]| >= | < |~)/ {
        class = ($0 ~ /if \(|case|valid|ready|_we|state|wait|kill|flush|done|hit|owed|busy/) ? "control" : "data"
        gsub(/\t/, " ")
        print class "\t" file "\t" NR "\t" $0
      }' "$file"
  done
}

# Test expected to catch a fault of each unit
unit_test() {
  case $1 in
    top)   [ "$file" = rtl/top/hw_lsu_csr.sv ] && echo registers || echo random_mix ;;
    order) echo atomics ;;
    ssp | ram) echo target3_store_sets ;;
    *)     echo random_mix ;;
  esac
}

# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------

draw() {
  local count=$1 seed=$2 only=${3:-} classes=${4:-control data} per_class next_id picked
  [ -f "$table" ] || printf '%s\n' \
    '# Deliberate test bugs: each row is one fault planted in a copy of the RTL, never in the product.' \
    '# id	unit	file	line	old	new	test' > "$table"
  next_id=$(( $(grep -v '^#' "$table" | cut -f1 | tr -d M | sort -n | tail -n 1) + 1 ))
  per_class=$((count / $(wc -w <<<"$classes")))
  for class in $classes; do
    # A line that a row already names is not drawn again
    picked=$(candidates | awk -F'\t' -v c="$class" -v u="$only" '
        NR == FNR { if ($1 !~ /^#/) taken[$3 "\t" $4] = 1; next }
        $1 == c && (u == "" || index($2, "rtl/" u "/") == 1) && !(($2 "\t" $3) in taken)' "$table" - |
      shuf -n "$per_class" --random-source=<(yes "$seed$class"))
    while IFS=$'\t' read -r _ file line text; do
      [ -n "$file" ] || continue
      local ops=() op old new
      for op in "${operators[@]}"; do
        old=${op%%@*}
        grep -qE -- "$old" <<<"$text" && ops+=("$op")
      done
      [ ${#ops[@]} -gt 0 ] || continue
      op=${ops[$(( (line + next_id) % ${#ops[@]} ))]}
      old=${op%%@*}
      new=${op#*@}
      local mutated
      mutated=$(sed -E "s/$old/$new/" <<<"$text")
      local unit
      unit=$(cut -d/ -f2 <<<"$file")
      [[ "$unit" == *.sv ]] && unit=top
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "M$next_id" "$unit" "$file" "$line" \
        "$(sed 's/^ *//' <<<"$text")" "$(sed 's/^ *//' <<<"$mutated")" "$(unit_test "$unit")" >> "$table"
      next_id=$((next_id + 1))
    done <<<"$picked"
  done
}

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

# Write the faulty line into the copy and print its line number, or 0 when
# the drawn text is gone. The drawn text is followed if edits have moved it.
plant() {
  local copy=$1 file=$2 line=$3 old=$4 new=$5 at
  at=$(awk -v n="$line" -v text="$old" '{ sub(/^ +/, "") } $0 == text { hits[++count] = NR }
    END { best = 0; for (k = 1; k <= count; k++) if (best == 0 || (hits[k] - n) ^ 2 < (best - n) ^ 2) best = hits[k]; print best }' "$file")
  if [ "$at" != 0 ]; then
    awk -v n="$at" -v new="$new" 'NR == n { sub(/[^ ].*$/, ""); print $0 new; next } { print }' \
      "$file" > "$copy/$file"
  fi
  echo "$at"
}

# One mutant: copy the RTL and testbench, plant the fault, build, run its test
run_one() {
  local models=$1 out=$2 id=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local copy=$out/$id at seed plusargs build=RVWMO
  if [[ "$test" == *:* ]]; then
    build=${test#*:}
    test=${test%%:*}
  fi
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy/"

  at=$(plant "$copy" "$file" "$line" "$old" "$new")
  if [ "$at" = 0 ]; then
    echo "$id: NOT RUN, the drawn line is gone from $file"
    return
  fi

  read -r seed plusargs < <(awk -v t="$test" '$1 == t { $1 = ""; print; exit }' dv/tests/test_list.txt)
  if [ -z "$seed" ]; then
    echo "$id: NOT RUN, test $test is not in the test list"
    return
  fi

  # The product model's objects are copied in with their dates, so only the
  # generated files that the fault changes are compiled again. The compiler's
  # dependency files name the product folder, and they must name the copy, or
  # a changed header would not rebuild the objects that include it.
  mkdir -p "$copy/build/dv/$build"
  find "$models/$build" -maxdepth 1 -type f -exec cp -a -t "$copy/build/dv/$build" {} +
  sed -i "s|$models/$build/||g" "$copy/build/dv/$build"/*.d
  if ! make -s -j 2 -C "$copy/dv" "$copy/build/dv/$build/Vtb" BUILD_DIR="$copy/build/dv" JOBS=2 > "$copy/build.log" 2>&1; then
    echo "$id: NOT RUN, the mutant does not build"
    return
  fi

  # The limit is on processor time so that a loaded machine does not end a run
  local status=0
  # shellcheck disable=SC2086
  (ulimit -t 600; timeout 1800 "$copy/build/dv/$build/Vtb" +TEST="$test" +SEED="$seed" $plusargs) \
    > "$copy/run.log" 2>&1 || status=$?
  echo "$id: $(verdict "$status" "$test" "$build" "$copy/run.log") ($file:$at)"
  rm -rf "$copy/build"
}

# A kill is the test's own failure: its FAIL line, written after a check or
# the cycle watchdog, or a design assertion, which stops Verilator with exit
# status 1. A crash, a signal, a time-out or a run with no verdict decides
# nothing.
verdict() {
  local status=$1 test=$2 build=$3 log=$4 assertion
  assertion=$(sed -nE 's/^\[[^]]*\] %Error: .*: Assertion failed in .*: assertion ([A-Za-z0-9_]+) failed$/\1/p' "$log" | head -n 1)
  if [ "$status" -eq 0 ] && grep -q "^PASS $test $build\$" "$log"; then
    echo "SURVIVED $test on $build"
  elif [ "$status" -eq 0 ] && grep -q "^FAIL $test $build " "$log"; then
    if grep -qE '^ERROR cycle [0-9]+: (hang: no retirement|program not finished)' "$log"; then
      echo "killed by $test on $build, watchdog"
    else
      echo "killed by $test on $build, check"
    fi
  elif [ "$status" -eq 1 ] && [ -n "$assertion" ] && grep -q 'Verilog \$stop' "$log"; then
    echo "killed by $test on $build, assertion $assertion"
  elif [ "$status" -eq 124 ] || [ "$status" -eq 152 ]; then
    echo "NOT RUN, $test timed out on $build"
  elif [ "$status" -gt 128 ]; then
    echo "NOT RUN, $test stopped by signal $((status - 128)) on $build"
  else
    echo "NOT RUN, $test ended with status $status and no verdict on $build"
  fi
}
export -f plant run_one verdict

run() {
  local out=$1 models results selected=" ${*:3} "
  models=$(realpath "$2")
  mkdir -p "$out"
  out=$(realpath "$out")
  results=$(grep -v '^#' "$table" | while IFS=$'\t' read -r id unit file line old new test; do
      if [ "$selected" != "  " ] && [[ "$selected" != *" $id "* ]]; then
        continue
      elif grep -q "^$id[[:space:]]" "$pending"; then
        echo "$id: PENDING, $(grep "^$id[[:space:]]" "$pending" | cut -f2)" >&2
      elif grep -qx "$unit" "$ci_units"; then
        printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$models" "$out" "$id" "$file" "$line" "$old" "$new" "$test"
      fi
    done | xargs -0 -n 8 -P "${MUTANT_JOBS:-4}" bash -c 'run_one "$@"' _)
  echo "$results" | sort -V
  local killed survived not_run
  killed=$(grep -c ': killed' <<<"$results" || true)
  survived=0
  local waived=0 id
  for id in $(grep ': SURVIVED' <<<"$results" | cut -d: -f1); do
    if grep -q "^$id[[:space:]]" "$waivers"; then
      waived=$((waived + 1))
    else
      survived=$((survived + 1))
    fi
  done
  not_run=$(grep -c ': NOT RUN' <<<"$results" || true)
  echo "mutants: $killed killed, $waived waived, $survived survived, $not_run not run," \
    "$(grep -vc '^#' "$pending") pending"

  [ "$survived" -eq 0 ] && [ "$not_run" -eq 0 ] && [ "$killed" -gt 0 ] && [ "$waived" -le 2 ]
}

# -----------------------------------------------------------------------------
# Prove
# -----------------------------------------------------------------------------

# Equivalence of the module that holds a row's line, with and without its
# fault, on both builds as synthesis reads them
prove() {
  local out=$1 id=$2 unit file line old new test copy at module
  IFS=$'\t' read -r _ unit file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "${file:-}" ]; then
    echo "$id: not in the table"
    return 1
  fi
  mkdir -p "$out"
  copy=$(realpath "$out")/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl "$copy/"
  at=$(plant "$copy" "$file" "$line" "$old" "$new")
  if [ "$at" = 0 ]; then
    echo "$id: the drawn line is gone from $file"
    return 1
  fi
  module=$(basename "$file" .sv)
  echo "$id: $file:$at, $module"
  EQUIV_JOBS=${MUTANT_JOBS:-4} scripts/equiv.sh "$copy/equiv" rtl "$copy/rtl" "$module"
}

case ${1:-} in
  draw)  draw "$2" "$3" "${4:-}" "${5:-}" ;;
  run)   shift; run "$@" ;;
  prove) prove "$2" "$3" ;;
  *)     echo "usage: $0 draw N SEED [UNIT [CLASS]] | run BUILD_DIR MODEL_DIR [ID...] | prove BUILD_DIR ID"; exit 2 ;;
esac
