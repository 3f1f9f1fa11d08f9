#!/usr/bin/env bash
# Coverage report: lists the coverage-off regions of rtl/ with their reasons, merges the runs of
# each block's benches with verilator_coverage, judges the first block's line and branch points
# (files of rtl/files.f) and its test plan's cover points against the limit, and prints each
# companion block's figures (files of rtl/<name>/files.f, its benches under tb/<name>/) as
# information, not yet a target.
# Usage: coverage.sh BUILD LIMIT.
set -euo pipefail

cov=$1
limit=$2
logs=$cov/logs
shopt -s nullglob
[[ "$limit" =~ ^[0-9]+$ ]] || { echo "FAIL coverage: limit '$limit' is no number"; exit 1; }
status=0

# ----------------------------------------------------------------------------------------------
# Exclusions: regions between "/* verilator coverage_off */  // reason" and
# "/* verilator coverage_on */". Verilator takes no text inside the pragma, so the reason is the
# line comment after it; a region without one, unclosed or nested fails.
# ----------------------------------------------------------------------------------------------
mapfile -t rtl_files < <(find rtl -type f -name '*.sv' | sort)
((${#rtl_files[@]} > 0)) || { echo "FAIL coverage: no RTL files under rtl/"; exit 1; }
awk '
  FNR == 1 { if (open) { print "FAIL coverage-off region " prev ":" start ": no coverage_on"; bad = 1 }
             open = 0; prev = FILENAME }
  /verilator[[:space:]]+coverage_off/ {
    if (open) { print "FAIL coverage-off region " FILENAME ":" FNR ": nested in the one from line " start; bad = 1 }
    reason = ""
    if (match($0, /\*\/[[:space:]]*\/\/[[:space:]]*/)) reason = substr($0, RSTART + RLENGTH)
    sub(/[[:space:]]+$/, "", reason)
    if (reason == "") { print "FAIL coverage-off region " FILENAME ":" FNR ": no reason on its line"; bad = 1 }
    open = 1; start = FNR; why = reason; next
  }
  /verilator[[:space:]]+coverage_on/ {
    if (!open) { print "FAIL coverage-on " FILENAME ":" FNR ": no region open"; bad = 1; next }
    print "EXCLUDED " FILENAME ":" start "-" FNR ": " why; regions++; open = 0
  }
  END {
    if (open) { print "FAIL coverage-off region " prev ":" start ": no coverage_on"; bad = 1 }
    printf "coverage-off regions: %d\n", regions
    exit bad
  }' "${rtl_files[@]}" || status=1

# ----------------------------------------------------------------------------------------------
# Runs by block: a run's bench is found from the tests.list (or tests_long.list) that names it;
# a bench under tb/<name>/ of a companion block counts for that block, every other for the first.
# ----------------------------------------------------------------------------------------------
companions=()
for list in rtl/*/files.f; do
  name=$(basename "$(dirname "$list")")
  [[ "$name" == common ]] || companions+=("$name")
done
declare -A bench_block=()
while IFS= read -r list; do
  dir=$(dirname "$list")
  block=vestige_clamp
  for name in "${companions[@]}"; do [[ "$dir" == tb/$name/* ]] && block=$name; done
  while read -r bench _; do bench_block[$bench]=$block; done \
    < <(sed -e 's/#.*//' "$list" | awk 'NF >= 3')
done < <(find tb -name tests.list -o -name tests_long.list | sort)

declare -A block_dats=() block_logs=()
dats=("$logs"/*.coverage.dat)
((${#dats[@]} > 0)) || { echo "FAIL coverage: no coverage files in $logs"; exit 1; }
for dat in "${dats[@]}"; do
  stem=$(basename "$dat" .coverage.dat)
  bench=${stem%%.*}
  block=${bench_block[$bench]:-}
  if [[ -z "$block" ]]; then
    echo "FAIL coverage: $dat is from bench $bench, which no tests.list names"
    status=1
    continue
  fi
  block_dats[$block]+="$dat"$'\n'
  [[ -f "$logs/$stem.log" ]] && block_logs[$block]+="$logs/$stem.log"$'\n'
done

# The files of a block's list, less comments and tool options.
block_files() {
  sed -e 's://.*::' "$1" | awk 'NF && $1 !~ /^[-+]/ {print $1}'
}

# Line and branch figures of one block: merges its runs, prints one line, judges if asked.
report_block() {
  local block=$1 filelist=$2 judged=$3 stem=$cov/coverage_$1 tag
  local -a block_runs
  mapfile -t block_runs < <(printf '%s' "${block_dats[$block]:-}" | sed '/^$/d')
  if [[ $judged == 1 ]]; then tag="coverage $block"; else tag="INFO coverage vc_$block (not yet a target)"; fi
  if ((${#block_runs[@]} == 0)); then
    echo "$tag: no bench run of this block left coverage data"
    return "$judged"
  fi
  verilator_coverage --write "$stem.dat" --write-info "$stem.info" "${block_runs[@]}" \
    >"$stem.merge.log" 2>&1 || { cat "$stem.merge.log"; echo "FAIL $tag: merge failed"; return 1; }
  awk -v limit="$limit" -v judged="$judged" -v tag="$tag" -v runs="${#block_runs[@]}" \
      -v uncovered="$stem.uncovered.txt" '
    FNR == NR { in_block[$1] = 1; next }
    /^SF:/ { file = substr($0, 4); mine = (file in in_block); next }
    !mine { next }
    /^DA:/ {
      split(substr($0, 4), field, ","); key = file ":" field[1]
      if (!(key in line_count) || field[2] + 0 > line_count[key]) line_count[key] = field[2] + 0
      next
    }
    /^BRDA:/ {
      split(substr($0, 6), field, ","); branch = file ":" field[1] "," field[2] "," field[3]
      branch_count[branch] += (field[4] == "-" ? 0 : field[4])
      next
    }
    END {
      printf "" > uncovered
      for (key in line_count) { lines++; if (line_count[key] > 0) lines_hit++; else print "line " key > uncovered }
      for (key in branch_count) {
        branches++; if (branch_count[key] > 0) branches_hit++; else print "branch " key > uncovered
      }
      if (lines == 0 || branches == 0) {
        print (judged ? "FAIL " : "") tag ": no line or branch points in its files"; exit judged
      }
      printf "%s: lines %d/%d (%.1f%%), branches %d/%d (%.1f%%), %d runs\n", tag, lines_hit, \
        lines, 100 * lines_hit / lines, branches_hit, branches, 100 * branches_hit / branches, runs
      if (!judged) exit 0
      printf "TARGET coverage line=%.1f%% branch=%.1f%% limit=%d%%\n", \
        100 * lines_hit / lines, 100 * branches_hit / branches, limit
      if (lines_hit * 100 < limit * lines) { print "FAIL coverage: lines below " limit "%"; bad = 1 }
      if (branches_hit * 100 < limit * branches) { print "FAIL coverage: branches below " limit "%"; bad = 1 }
      exit bad
    }' <(block_files "$filelist") "$stem.info" || return 1
  sort -o "$stem.uncovered.txt" "$stem.uncovered.txt"
  echo "$tag: uncovered points listed in $stem.uncovered.txt"
}

# Cover points of one block: "COVER <name> <count>" lines of its run logs and the SVA cover
# points (page v_user) of its merged data, summed per name; judged for the first block only.
report_covers() {
  local block=$1 judged=$2 tag
  if [[ $judged == 1 ]]; then tag="cover point"; else tag="INFO cover point (vc_$block, not yet a target)"; fi
  [[ -f $cov/coverage_$block.dat ]] || { echo "$tag: no merged data"; return "$judged"; }
  {
    printf '%s' "${block_logs[$block]:-}" | sed '/^$/d' | xargs -r cat | grep -a '^COVER' || true
    tr '\001\002' '\t=' <"$cov/coverage_$block.dat" | awk -F'\t' '/page=v_user/ {
      for (i = 1; i <= NF; i++) { split($i, kv, "="); value[kv[1]] = substr($i, length(kv[1]) + 2) }
      count = $NF; sub(/.* /, "", count)
      print "COVER " value["o"] "@" value["f"] ":" value["l"] " " count
    }'
  } | awk -v judged="$judged" -v tag="$tag" '
    $1 == "COVER" && NF == 3 && $3 ~ /^[0-9]+$/ { total[$2] += $3; next }
    { print "FAIL " tag ": unparsed line: " $0; bad = 1 }
    END {
      for (name in total) {
        print (judged ? "COVER " : tag " ") name " " total[name]; points++
        if (total[name] == 0 && judged) { print "FAIL cover point " name ": never hit"; bad = 1 }
      }
      if (points == 0 && judged) { print "FAIL cover points: no run reported a cover point"; bad = 1 }
      printf "%s: %d points\n", (judged ? "cover points" : tag), points
      exit bad
    }' || return 1
}

report_block vestige_clamp rtl/files.f 1 || status=1
report_covers vestige_clamp 1 || status=1
for name in "${companions[@]}"; do
  report_block "$name" "rtl/$name/files.f" 0 || status=1
  report_covers "$name" 0 || status=1
done
exit $status
