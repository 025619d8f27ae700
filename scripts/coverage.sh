#!/usr/bin/env bash
# =============================================================================
# coverage.sh : merge per-test coverage and report it per unit
# =============================================================================
# Usage: coverage.sh MODEL_DIR OUT_DIR BUILD...
#   MODEL_DIR holds the models, coverage/BUILD/TEST.dat of every listed test
#   and the test logs
set -euo pipefail
export TMPDIR=/tmp

model_dir=$1
data_dir=$1/coverage
out_dir=$2
shift 2
builds=("$@")
test_list=dv/tests/test_list.txt
exclusions=dv/coverage_exclusions.txt
units=(lq sq csb order pipe ssp top lib ram)
required=90

# Review rows that no condition expresses, and the tests that cover them
review_tests=(
  'DR-5 dr5_set_order'
  'DR-7 dr7_head_flush'
  'DR-10 dr10_stale_lfst'
  'DR-12 dr12_csb_youngest'
  'DR-13 dr13_line_writes'
  'DR-14 dr14_training_hold'
  'DR-15 review_amo_retire'
  'DR-17 review_refill_in_l2'
  'DR-18 review_head_inval'
  'DR-19 review_done_before_inval'
  'DR-21 squash_random'
  'DR-22 barrier_requests'
  'DR-23 random_mix'
  'DR-24 lq/mark_other_page'
  'DR-25 lq/inv_mark_late_result'
  'DR-26 dr26_split_store_one_free'
  'DR-31 split_load_marks'
  'CSB-1 csb_two_entries'
  'CSB-2 review_done_before_inval'
  'CSB-4 csb_hot_line'
  'CSB-6 csb_hot_line'
  'CSB-7 model_merge_write_stage'
)

command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage is not installed"; exit 1; }
[ -f "$exclusions" ] || { echo "coverage: $exclusions is missing"; exit 1; }
mkdir -p "$out_dir"
report=$out_dir/report.txt
: > "$report"
status=0

for build in "${builds[@]}"; do

  # ---------------------------------------------------------------------------
  # Data files of every listed test, merged
  # ---------------------------------------------------------------------------

  # A data file older than the model that wrote it comes from an earlier model
  files=()
  missing=0
  while read -r name _; do
    if [[ "$name" == *:* ]]; then
      [[ "${name#*:}" == "$build" ]] || continue
      name=${name%%:*}
    fi
    file=$data_dir/$build/${name//\//.}.dat
    model=$model_dir/$build/Vtb
    [[ "$name" == */* ]] && model=$model_dir/unit_${name%%/*}/$build/Vtb
    if [ ! -s "$file" ]; then
      echo "coverage: no data file for $name on $build" | tee -a "$report"
      missing=$((missing + 1))
    elif [ ! -f "$model" ] || [ "$file" -ot "$model" ]; then
      echo "coverage: data file for $name on $build is older than its model $model" | tee -a "$report"
      missing=$((missing + 1))
    else
      files+=("$file")
    fi
  done < <(grep -v '^[[:space:]]*$' "$test_list")
  if [ ${#files[@]} -eq 0 ]; then
    echo "coverage: no data for $build" | tee -a "$report"
    status=1
    continue
  fi
  [ $missing -eq 0 ] || status=1

  # verilator_coverage skips a line it does not know, so every line is checked here
  bad=$(LC_ALL=C grep -HvE "^(# SystemC::Coverage-3|C '.*' [0-9]+)\$" "${files[@]}" | head -n 3 || true)
  if [ -n "$bad" ]; then
    echo "coverage: cannot parse:" | tee -a "$report"
    echo "$bad" | cut -c1-200 | sed 's/^/    /' | tee -a "$report"
    status=1
  fi
  merged=$out_dir/$build.dat
  verilator_coverage --write "$merged" "${files[@]}" > "$out_dir/$build.merge.log" 2>&1 ||
    { echo "coverage: merge of $build failed"; tail -n 5 "$out_dir/$build.merge.log"; status=1; continue; }
  verilator_coverage --annotate "$out_dir/$build.annotated" --annotate-min 1 "$merged" \
    > "$out_dir/$build.annotate.log" 2>&1 || true

  # ---------------------------------------------------------------------------
  # Points per unit and cover points
  # ---------------------------------------------------------------------------

  awk -v build="$build" -v required="$required" -v units="${units[*]}" \
      -v exclusions="$exclusions" -v report="$report" '
    BEGIN {
      failed = 0
      n = split(units, unit_list, " ")
      while ((getline row < exclusions) > 0) {
        if (row ~ /^[[:space:]]*(#|$)/) continue
        if (split(row, part, " ") < 4) { print "coverage: exclusion without a reason: " row >> report; failed = 1; continue }
        if (part[1] != build && part[1] != "both") continue
        key = part[2] " " part[3]
        reason = row
        sub(/^[^ ]+ +[^ ]+ +[^ ]+ +/, "", reason)
        excluded[key] = reason
        used[key] = 0
      }
    }

    # Each point is a list of fields, a name and its value split by control characters
    /^#/ { next }
    !/^C \047.*\047 [0-9]+$/ { print "coverage: cannot parse: " $0 >> report; failed = 1; next }
    {
      count = $NF
      key = $0
      sub(/^C \047/, "", key)
      sub(/\047 [0-9]+$/, "", key)
      delete field
      m = split(key, pairs, "\001")
      for (k = 2; k <= m; k++) {
        split(pairs[k], kv, "\002")
        field[kv[1]] = kv[2]
      }
      file = field["f"]; page = field["page"]; name = field["o"]
      if (file == "" || page == "" || field["l"] == "") { print "coverage: point without file, line or page: " $0 >> report; failed = 1; next }
      kind = page
      sub(/\/.*/, "", kind)

      if (kind == "v_user") {
        if (file !~ /^rtl\// && file !~ /tb_cover\.sv$/) next
        group = (file ~ /^rtl\//) ? "rtl" : "plan"
        user_key = group SUBSEP name SUBSEP file
        if (!(user_key in user_hits)) { user_hits[user_key] = 0; order[++users] = user_key }
        user_hits[user_key] += count
        user_where[user_key] = file ":" field["l"]
        next
      }
      if (kind != "v_line" && kind != "v_branch") { print "coverage: unknown point type " page >> report; failed = 1; next }
      if (file !~ /^rtl\//) next

      # Instances of one module in different testbenches are one point
      point = kind SUBSEP file SUBSEP field["l"] SUBSEP field["n"] SUBSEP name
      hits[point] += count
      where[point] = file ":" field["l"]
    }

    END {
      for (point in hits) {
        split(point, p, SUBSEP)
        kind = (p[1] == "v_line") ? "line" : "branch"
        # An exclusion names a line, a line and point name, or a line, column and point name
        place = kind " " where[point]
        named = place ":" p[5]
        exact = place ":" p[4] ":" p[5]
        if (named in excluded) place = named
        if (exact in excluded) place = exact
        if (place in excluded) { used[place]++; dropped[kind]++; continue }
        file = p[2]
        unit = file
        sub(/^rtl\//, "", unit)
        unit = (unit ~ /\//) ? substr(unit, 1, index(unit, "/") - 1) : "top"
        if (unit == "include") unit = "top"
        total[unit, kind]++
        all[kind]++
        if (hits[point] > 0) { hit[unit, kind]++; all_hit[kind]++ }
        else unhit[++unhits] = exact
      }

      printf "%s\n\n", build >> report
      printf "%-8s %20s %20s\n", "unit", "line points", "branch points" >> report
      for (k = 1; k <= n; k++) {
        u = unit_list[k]
        if (total[u, "line"] == 0) { printf "coverage: no line points for unit %s\n", u >> report; failed = 1; continue }
        printf "%-8s %12d/%-5d %5.1f%% %12d/%-5d %5.1f%%\n", u,
          hit[u, "line"], total[u, "line"], 100 * hit[u, "line"] / total[u, "line"],
          hit[u, "branch"], total[u, "branch"],
          total[u, "branch"] ? 100 * hit[u, "branch"] / total[u, "branch"] : 100 >> report
      }
      for (kind in all) {
        share[kind] = 100 * all_hit[kind] / all[kind]
      }
      if (!("line" in all) || !("branch" in all)) { print "coverage: no line or branch points" >> report; failed = 1 }
      printf "%-8s %12d/%-5d %5.1f%% %12d/%-5d %5.1f%%\n", "total",
        all_hit["line"], all["line"], share["line"], all_hit["branch"], all["branch"], share["branch"] >> report
      printf "excluded: %d line and %d branch points\n", dropped["line"], dropped["branch"] >> report
      for (kind in all) {
        if (share[kind] < required) {
          printf "coverage: %s points of %s at %.1f%%, below %d%%\n", kind, build, share[kind], required >> report
          failed = 1
        }
      }

      # Plan points first, each group in the order of its source lines
      printf "\ncover points (group, name, hits, source)\n" >> report
      close(report)
      sorter = "sort -t: -k1,1 -k2,2 -k3,3n | cut -d: -f4- >> " report
      for (k = 1; k <= users; k++) {
        split(order[k], cover, SUBSEP)
        place = "user " cover[2]
        state = (user_hits[order[k]] > 0) ? user_hits[order[k]] : "NOT HIT"
        if (place in excluded) { used[place]++; state = state " (excluded: " excluded[place] ")"; plan_out++ }
        else if (cover[1] == "plan" && user_hits[order[k]] > 0) plan_hit++
        if (cover[1] == "plan") plan_all++
        printf "%s:%s:  %-4s %-34s %-8s %s\n", cover[1], user_where[order[k]], cover[1], cover[2], state,
          user_where[order[k]] | sorter
      }
      close(sorter)
      printf "plan cover points: %d hit of %d, %d excluded\n", plan_hit, plan_all - plan_out, plan_out >> report
      if (plan_all == 0) { print "coverage: no plan cover points" >> report; failed = 1 }

      printf "\nunhit line and branch points\n" >> report
      close(report)
      for (k = 1; k <= unhits; k++) printf "  %s\n", unhit[k] | "sort -t: -k1,1 -k2,2n >> " report
      close("sort -t: -k1,1 -k2,2n >> " report)

      for (place in used) {
        if (used[place] == 0) { printf "coverage: exclusion %s matches no point of %s\n", place, build >> report; failed = 1 }
      }
      exit failed
    }' "$merged" || status=1

  # ---------------------------------------------------------------------------
  # Review rows named by their tests
  # ---------------------------------------------------------------------------

  echo "" >> "$report"
  echo "review rows covered by tests" >> "$report"
  for row in "${review_tests[@]}"; do
    read -r id test <<< "$row"
    result=$model_dir/logs/${test//\//.}.$build.log.result
    if [ -f "$result" ]; then
      printf '  %-6s %-28s %s\n' "$id" "$test" "$(cut -d' ' -f1 "$result")" >> "$report"
    else
      echo "coverage: $test of review row $id did not run on $build" >> "$report"
    fi
  done
  echo "" >> "$report"
done

grep -v '^  ' "$report" | sed '/^$/d'
echo "report: $report"
[ $status -eq 0 ] && ! grep -q '^coverage:' "$report"
