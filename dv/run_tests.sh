#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run every listed test on every build and count results
# =============================================================================
set -uo pipefail

build_dir=$1
test_list=$2
known_list=$3
shift 3
builds=("$@")
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-600}
logs=$build_dir/logs
coverage=$build_dir/coverage
mkdir -p "$logs"

# One simulation, its verdict taken from the PASS line of its log. The time
# limit is on processor time, with a wall-clock limit three times longer for
# a run that hangs asleep, so that a loaded machine does not fail a test.
# A name unit/test runs the unit testbench of that unit
# A name test.N runs test again under the seed of its own line
# A model built with coverage writes its counts to one data file per test
# Every flop and memory starts from random values, seeded by the test seed
run_one() {
  local build=$1 name=$2 seed=$3
  shift 3
  local log=$logs/${name//\//.}.${build}.log
  local data=$coverage/$build/${name//\//.}.dat
  local binary=$build_dir/$build/Vtb test=$name
  if [[ "$test" =~ ^(.+)\.[0-9]+$ ]]; then
    test=${BASH_REMATCH[1]}
  fi
  if [[ "$test" == */* ]]; then
    binary=$build_dir/unit_${test%%/*}/$build/Vtb
    test=${test#*/}
  fi
  local start=$SECONDS
  mkdir -p "$coverage/$build"
  rm -f "$data"

  # Verilator takes a seed of 0 as a request for a seed of its own choosing
  local rc=1
  local command=("$binary" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2
    +verilator+seed+"$seed" +verilator+coverage+file+"$data" "$@")
  echo "run: ${command[*]}" > "$log"
  if [[ "$seed" =~ ^[0-9]+$ ]] && [ ${#seed} -le 10 ] && [ "$seed" -ge 1 ] && [ "$seed" -le 2147483647 ]; then
    (ulimit -t "$timeout_s"; timeout $((3 * timeout_s)) "${command[@]}") >> "$log" 2>&1
    rc=$?
  else
    echo "ERROR seed $seed is outside 1 to 2147483647 and cannot seed the initial values" >> "$log"
  fi
  local verdict=FAIL
  if [ $rc -eq 0 ] && grep -q "^PASS $test $build" "$log"; then
    verdict=PASS
  fi
  printf '%s %s %s %ds\n' "$verdict" "$name" "$build" $((SECONDS - start)) > "$log.result"
  return 0
}
export -f run_one
export build_dir logs coverage timeout_s

jobs_file=$logs/jobs
: > "$jobs_file"
# A name test:BUILD in the list runs on that build only
for build in "${builds[@]}"; do
  grep -v '^[[:space:]]*$' "$test_list" | while read -r name seed extra; do
    if [[ "$name" == *:* ]]; then
      [[ "${name#*:}" == "$build" ]] || continue
      name=${name%%:*}
    fi
    rm -f "$logs/${name//\//.}.$build.log.result"
    echo "$build $name $seed${extra:+ $extra}" >> "$jobs_file"
  done
done

# Longest tests first, so that none of them starts last
long_tests='^(target1_hit_mix|random_mix([.][0-9]+)?|predictor_modes|dr7_head_flush|reset_traffic([.][0-9]+)?|dr6_committed_flush|dr2_wake_window|dr13_line_writes|dr11_store_miss|target2_store_stream|dr9_dispatch_flush)$'
awk -v long="$long_tests" '$2 ~ long' "$jobs_file" > "$jobs_file.order"
awk -v long="$long_tests" '$2 !~ long' "$jobs_file" >> "$jobs_file.order"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$jobs_file.order"

passed=0
failed=0
known=0
while read -r build name seed extra; do
  log=$logs/${name//\//.}.$build.log
  result_file=$log.result
  if [ -f "$result_file" ]; then
    read -r verdict _ _ seconds < "$result_file"
  else
    verdict=FAIL
    seconds=-
  fi
  grep -E "^(target|distinct-line|write-miss|writes-per-line)" "$log" 2>/dev/null | sed 's/^/      /'
  reason=$(awk -v t="$name" -v b="$build" '$1 == t || $1 == t ":" b { $1 = ""; sub(/^ /, ""); print; exit }' "$known_list")
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    [ -n "$reason" ] && verdict="PASS (listed as known issue)"
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    verdict="KNOWN"
  else
    failed=$((failed + 1))
  fi
  printf '%-6s %-22s %-6s %5s  %s\n' "$verdict" "$name" "$build" "$seconds" "$reason"
done < "$jobs_file"

echo "known failures: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
