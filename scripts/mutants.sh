#!/usr/bin/env bash
# =============================================================================
# mutants.sh : draw and run the RTL mutant table
# =============================================================================
# Usage: mutants.sh draw N SEED   add N rows (half control, half data) to the table
#        mutants.sh run BUILD_DIR  run every row whose unit is listed in CI_UNITS
set -euo pipefail

table=dv/mutants/mutants.tsv
ci_units=dv/mutants/ci_units.txt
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
  local count=$1 seed=$2 next_id picked
  [ -f "$table" ] || printf '%s\n' \
    '# Deliberate test bugs: each row is one fault planted in a copy of the RTL, never in the product.' \
    '# id	unit	file	line	old	new	test' > "$table"
  next_id=$(( $(grep -vc '^#' "$table" || true) + 1 ))
  for class in control data; do
    picked=$(candidates | awk -F'\t' -v c="$class" '$1 == c' |
      shuf -n $((count / 2)) --random-source=<(yes "$seed$class"))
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

run() {
  local out=$1 killed=0 survived=0 broken=0
  mkdir -p "$out"
  while IFS=$'\t' read -r id unit file line old new test; do
    [[ "$id" == \#* || -z "$id" ]] && continue
    grep -qx "$unit" "$ci_units" || continue
    local copy=$out/$id
    rm -rf "$copy"
    mkdir -p "$copy"
    cp -r rtl "$copy/"
    local current
    current=$(sed -n "${line}p" "$copy/$file" | sed 's/^ *//')
    if [ "$current" != "$old" ]; then
      echo "$id: line $file:$line no longer holds the drawn text"
      broken=$((broken + 1))
      continue
    fi
    local indent
    indent=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^( *).*/\1/')
    awk -v n="$line" -v text="$indent$new" 'NR == n { print text; next } { print }' \
      "$file" > "$copy/$file"
    if make -s -C dv run-one RTL_ROOT="$(realpath "$copy")" BUILD_DIR="$(realpath "$copy")/sim" \
         TEST="$test" > "$copy/log" 2>&1; then
      echo "$id ($unit $file:$line): SURVIVED"
      survived=$((survived + 1))
    elif grep -q 'BUILD FAILED' "$copy/log"; then
      echo "$id ($unit $file:$line): does not build"
      broken=$((broken + 1))
    else
      echo "$id ($unit $file:$line): killed by $test"
      killed=$((killed + 1))
    fi
  done < "$table"
  echo "mutants: $killed killed, $survived survived, $broken not run"
  [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
}

case ${1:-} in
  draw) draw "$2" "$3" ;;
  run)  run "$2" ;;
  *)    echo "usage: $0 draw N SEED | run BUILD_DIR"; exit 2 ;;
esac
