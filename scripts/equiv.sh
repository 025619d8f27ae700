#!/usr/bin/env bash
# =============================================================================
# equiv.sh : module equivalence of two RTL trees
# =============================================================================
# Usage: equiv.sh BUILD_DIR GOLD_RTL GATE_RTL [MODULE...]
#                                  say whether synthesis reads the same text from
#                                  both trees, then prove with eqy that each module
#                                  has the same logic in both, on both builds at
#                                  full size and at the layout sizes of syn/Makefile.
#                                  EQUIV_NOMATCH names signals left unmatched.
set -euo pipefail

out=$(realpath -m "$1")
gold=$(realpath "$2")
gate=$(realpath "$3")
shift 3
layout=$(sed -n 's/^PNR_SIZES *?= *//p' syn/Makefile)
[ -n "$layout" ] || { echo "equiv: no PNR_SIZES in syn/Makefile"; exit 1; }

# The file list names paths from the repository root
mkdir -p "$out"
sed "s|rtl/|$gold/|" "$gold/hw_lsu.f" > "$out/gold.f"
sed "s|rtl/|$gate/|" "$gate/hw_lsu.f" > "$out/gate.f"

# One eqy run, its verdict from its exit status
prove_one() {
  local module=$1 build=$2 sizes=$3 defines=$4 name
  name=$module.$build.$sizes
  cat > "$out/$name.eqy" <<EOF
[gold]
read_slang -D SYNTHESIS -D HW_ASAP7_MACROS $defines -f $out/gold.f --top $module -G MemModel=hw_lsu_pkg::MM_$build
prep -top $module

[gate]
read_slang -D SYNTHESIS -D HW_ASAP7_MACROS $defines -f $out/gate.f --top $module -G MemModel=hw_lsu_pkg::MM_$build
prep -top $module

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EOF
  # Signals that only the assertions still read are left unmatched
  if [ -n "${EQUIV_NOMATCH:-}" ]; then
    {
      echo "[match $module]"
      for signal in $EQUIV_NOMATCH; do
        printf 'gold-nomatch %s\ngate-nomatch %s\n' "$signal" "$signal"
      done
      echo "gold-match *"
    } >> "$out/$name.eqy"
  fi
  rm -rf "${out:?}/$name"
  if eqy -f -j "${EQUIV_JOBS:-2}" -d "$out/$name" "$out/$name.eqy" > "$out/$name.log" 2>&1; then
    echo "$module $build $sizes: equivalent"
  else
    echo "$module $build $sizes: NOT PROVEN, see $out/$name.log"
    return 1
  fi
}

declare -A size_defines=([full]="" [layout]="$(printf -- '-D HW_LSU_%s ' $layout)")

# Preprocessed text of the whole file list, as synthesis reads it
for sizes in full layout; do
  for tree in gold gate; do
    # shellcheck disable=SC2086
    slang -E -D SYNTHESIS -D HW_ASAP7_MACROS ${size_defines[$sizes]} -f "$out/$tree.f" \
      > "$out/$tree.$sizes.sv"
  done
  if cmp -s "$out/gold.$sizes.sv" "$out/gate.$sizes.sv"; then
    echo "synthesis text at $sizes size: identical"
  else
    echo "synthesis text at $sizes size: differs"
  fi
done

status=0
for module in "$@"; do
  for build in RVWMO RVTSO; do
    for sizes in full layout; do
      prove_one "$module" "$build" "$sizes" "${size_defines[$sizes]}" || status=1
    done
  done
done
exit $status
