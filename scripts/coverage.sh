#!/usr/bin/env bash
# Coverage report: merges every run's coverage file with verilator_coverage,
# sums line and branch points of the RTL only (rtl/), less the waived lines,
# and sums the test plan's cover points from the run logs and SVA covers.
set -euo pipefail

cov=$1 waivers=$2 limit=$3
logs=$cov/logs
shopt -s nullglob
dats=("$logs"/*.coverage.dat)
((${#dats[@]} > 0)) || { echo "FAIL coverage: no coverage files in $logs"; exit 1; }
[[ -f "$waivers" ]] || { echo "FAIL coverage: $waivers not found"; exit 1; }
verilator_coverage --write "$cov/merged.dat" --write-info "$cov/merged.info" "${dats[@]}" \
  >"$cov/merge.log" 2>&1 || { cat "$cov/merge.log"; echo "FAIL coverage: merge failed"; exit 1; }

status=0
# Waivers are "file:line reason" or "file:first-last reason"; a waived line
# drops its line and branch points. A waiver that matches no point, or one of
# whose points was hit, is stale (it no longer marks unreachable code), so it
# fails the report.
awk -v limit="$limit" -v uncovered="$cov/uncovered.txt" '
  FNR == NR {
    if ($0 ~ /^[[:space:]]*(#|$)/) next
    key = $1; $1 = ""; sub(/^ +/, "")
    if (key !~ /^rtl\/[^:]+:[0-9]+(-[0-9]+)?$/ || $0 == "") {
      print "FAIL coverage waiver: unparsed line: " key " " $0; bad = 1; next
    }
    reason[key] = $0; order[++nwaivers] = key
    split(key, where, ":"); split(where[2], span, "-"); if (span[2] == "") span[2] = span[1]
    for (line = span[1] + 0; line <= span[2] + 0; line++) waiver_of[where[1] ":" line] = key
    next
  }
  /^SF:/ { file = substr($0, 4); rtl = (file ~ /^rtl\//); next }
  !rtl { next }
  /^DA:/ {
    split(substr($0, 4), field, ","); key = file ":" field[1]
    if (!(key in line_count) || field[2] + 0 > line_count[key])
      line_count[key] = field[2] + 0
    next
  }
  /^BRDA:/ {
    split(substr($0, 6), field, ","); key = file ":" field[1]
    branch = key "," field[2] "," field[3]
    branch_line[branch] = key
    branch_count[branch] += (field[4] == "-" ? 0 : field[4])
    next
  }
  END {
    printf "" > uncovered
    for (key in line_count) {
      hit = line_count[key] > 0
      if (key in waiver_of) { waiver = waiver_of[key]; waived_points[waiver]++
        if (hit) waived_hit[waiver]++; continue }
      lines++; if (hit) lines_hit++; else print "line " key > uncovered
    }
    for (branch in branch_count) {
      key = branch_line[branch]
      hit = branch_count[branch] > 0
      if (key in waiver_of) { waiver = waiver_of[key]; waived_points[waiver]++
        if (hit) waived_hit[waiver]++; continue }
      branches++; if (hit) branches_hit++; else print "branch " branch > uncovered
    }
    for (i = 1; i <= nwaivers; i++) {
      key = order[i]
      verdict = !(key in waived_points) ? "FAIL: no coverage point there" \
              : (key in waived_hit) ? "FAIL: a waived point was hit" \
              : "excluded, " waived_points[key] " points"
      if (verdict ~ /^FAIL/) bad = 1
      print "WAIVER " key " (" verdict "): " reason[key]
    }
    if (lines == 0 || branches == 0) { print "FAIL coverage: no RTL line or branch points"; exit 1 }
    printf "coverage: lines %d/%d, branches %d/%d (RTL only, %d waivers)\n", \
      lines_hit, lines, branches_hit, branches, nwaivers
    printf "TARGET coverage line=%.1f%% branch=%.1f%% limit=%d%%\n", \
      100 * lines_hit / lines, 100 * branches_hit / branches, limit
    if (lines_hit * 100 < limit * lines) { print "FAIL coverage: lines below " limit "%"; bad = 1 }
    if (branches_hit * 100 < limit * branches) {
      print "FAIL coverage: branches below " limit "%"; bad = 1
    }
    exit bad
  }' "$waivers" "$cov/merged.info" || status=1
sort -o "$cov/uncovered.txt" "$cov/uncovered.txt"
echo "coverage: uncovered points listed in $cov/uncovered.txt"

# Cover points: "COVER <name> <count>" lines of the run logs and the SVA
# cover points (page v_user) of the merged data, summed per name.
{
  cat "$logs"/*.log | grep -a '^COVER' || true
  tr '\001\002' '\t=' <"$cov/merged.dat" | awk -F'\t' '/page=v_user/ {
    for (i = 1; i <= NF; i++) { split($i, kv, "="); value[kv[1]] = substr($i, length(kv[1]) + 2) }
    count = $NF; sub(/.* /, "", count)
    print "COVER " value["o"] "@" value["f"] ":" value["l"] " " count
  }'
} | awk '
  $1 == "COVER" && NF == 3 && $3 ~ /^[0-9]+$/ { total[$2] += $3; next }
  { print "FAIL cover point: unparsed line: " $0; bad = 1 }
  END {
    for (name in total) {
      print "COVER " name " " total[name]; points++
      if (total[name] == 0) { print "FAIL cover point " name ": never hit"; bad = 1 }
    }
    if (points == 0) { print "FAIL cover points: no run reported a cover point"; bad = 1 }
    printf "cover points: %d\n", points
    exit bad
  }' || status=1
exit $status
