#!/usr/bin/env bash
# Runs the mutant table: each row's one-line fault is applied to a copy of rtl/,
# the row's bench is built against that copy and the row's test is run on it.
# Usage: run_mutants.sh TABLE BUILD_DIR [ID...]; the Verilator command comes in VL_CMD.
#        run_mutants.sh --passed-over TABLE BUILD_DIR: the equivalence proofs of the lines that
#        the draw passed over (mutants/equiv_engine.sby), each expected PASS or FAIL.
set -euo pipefail

# Replaces old by new on the named line; if the line has moved, on the one line
# of the file that holds old. Zero or several candidate lines fail the row.
apply_edit() {
  python3 - "$@" <<'EOF'
import sys
path, line_no, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
hits = [i for i, text in enumerate(lines) if old in text]
if 0 < line_no <= len(lines) and lines[line_no - 1].count(old) == 1:
    index = line_no - 1
elif len(hits) == 1 and lines[hits[0]].count(old) == 1:
    index = hits[0]
    print(f"moved: old text found at line {index + 1}, not {line_no}")
else:
    sys.exit(f"old text matches {len(hits)} lines of {path}, none at line {line_no}")
lines[index] = lines[index].replace(old, new, 1)
open(path, 'w').write('\n'.join(lines))
EOF
}

if [[ "${1:-}" == --passed-over ]]; then
  table=$2 out=$3
  mkdir -p "$out"
  status=0
  while IFS=$'\t' read -r task class location old new expect || [[ -n "$task" ]]; do
    [[ -z "$task" || "$task" == \#* ]] && continue
    file=${location%%:*}
    mkdir -p "$out/$task"
    cp "$file" "$out/$task/vc_engine_gate.sv"
    if ! apply_edit "$out/$task/vc_engine_gate.sv" "${location##*:}" "$old" "$new" >/dev/null \
      || ! apply_edit "$out/$task/vc_engine_gate.sv" 4 "module vc_engine" "module vc_engine_gate" \
        >/dev/null; then
      echo "FAIL equivalence $task $location: edit not applied"
      status=1
      continue
    fi
    (cd mutants && timeout 900 sby -f -d "$(realpath "$out")/sby_$task" equiv_engine.sby "$task") \
      >"$out/$task.log" 2>&1 || true
    result=$(grep -oE 'DONE \((PASS|FAIL)' "$out/$task.log" | grep -oE 'PASS|FAIL' || echo ERROR)
    if [[ "$result" == "$expect" ]]; then
      echo "EQUIV-OK $task $location: proof $result as expected"
    else
      echo "FAIL equivalence $task $location: proof $result, expected $expect (see $out/$task.log)"
      status=1
    fi
  done <"$table"
  exit $status
fi

table=$1 out=$2
shift 2
only=" $* "
RUN_TIMEOUT=${RUN_TIMEOUT:-900}
base=${BASE_BUILD:-build}
BUILD_TIMEOUT=${BUILD_TIMEOUT:-1800}
read -r -a vl_cmd <<<"${VL_CMD:?VL_CMD not set}"
mkdir -p "$out"
# Read a copy, so that an edit of the table during a run cannot shift its rows.
cp "$table" "$out/table.tsv"
table=$out/table.tsv
summary="$out/summary.txt"
: >"$summary"
say() { echo "$@" | tee -a "$summary"; }

# Failure text of the test conventions; a kill needs one of these in the log.
check_text='(^|[^[:alnum:]_-])FAIL([^[:alnum:]_]|$)|Assertion failed'

# The bench directory is the one whose tests.list has the row's exact test line.
bench_dir() {
  local tb=$1 test=$2 seed=$3 list
  for list in $(find tb -name tests.list | sort); do
    if awk -v tb="$tb" -v t="$test" -v s="$seed" '{sub(/#.*/, "")}
        $1 == tb && $2 == t && $3 == s && NF == 3 {found = 1} END {exit !found}' "$list"; then
      dirname "$list"
      return 0
    fi
  done
  return 1
}

killed=0 waived=0 survived=0 errors=0 rows=0 control=0 datapath=0 waiver_rows=0
declare -A baseline=()

while IFS=$'\t' read -r id class location old new tb test seed waiver || [[ -n "$id" ]]; do
  [[ -z "$id" || "$id" == \#* ]] && continue
  rows=$((rows + 1))
  [[ "$class" == control ]] && control=$((control + 1))
  [[ "$class" == datapath ]] && datapath=$((datapath + 1))
  [[ -n "${waiver:-}" ]] && waiver_rows=$((waiver_rows + 1))
  [[ "$only" != "  " && "$only" != *" $id "* ]] && continue
  file=${location%%:*} line_no=${location##*:}
  dir=$out/$id
  log=$dir/run.log
  rm -rf "$dir"
  mkdir -p "$dir"
  fail_row() {
    say "ERROR $id $location ($tb.$test seed=$seed): $1"
    errors=$((errors + 1))
  }
  if ! bench=$(bench_dir "$tb" "$test" "$seed"); then
    fail_row "no tests.list line '$tb $test $seed' (known-fail lines do not count)"
    continue
  fi
  # The test must pass on the unmutated RTL, or its failure on the copy means nothing.
  key="$tb $test $seed"
  if [[ -z "${baseline[$key]:-}" ]]; then
    baseline[$key]=fail
    if [[ -x $base/$tb/V$tb && -f $base/$tb/built.ok ]] \
      && timeout --kill-after=10 "$RUN_TIMEOUT" "$base/$tb/V$tb" "+TEST=$test" \
        +verilator+rand+reset+2 "+verilator+seed+$seed" "+verilator+coverage+file+$dir/base.dat" \
        </dev/null >"$dir/baseline.log" 2>&1 \
      && ! grep -Eq "$check_text|%Error|%Fatal" "$dir/baseline.log" \
      && grep -Eq "^PASS $tb\.$test([[:space:]:]|$)" "$dir/baseline.log"; then
      baseline[$key]=pass
    fi
  fi
  if [[ "${baseline[$key]}" != pass ]]; then
    fail_row "test does not pass on the unmutated RTL ($base/$tb)"
    continue
  fi
  cp -r rtl "$dir/rtl"
  sed -e "s:^rtl/:$dir/rtl/:" rtl/files.f >"$dir/rtl/files.f"
  if ! apply_edit "$dir/$file" "$line_no" "$old" "$new" >"$dir/edit.log" 2>&1; then
    fail_row "edit not applied: $(tail -n 1 "$dir/edit.log")"
    continue
  fi
  if diff -q "$file" "$dir/$file" >/dev/null; then
    fail_row "edit changed nothing"
    continue
  fi
  diff "$file" "$dir/$file" >"$dir/mutant.diff" || true
  if ! timeout --kill-after=30 "$BUILD_TIMEOUT" "${vl_cmd[@]}" -f "$dir/rtl/files.f" \
    tb/checkers/*.sv -f "$bench/files.f" --top-module "$tb" -Mdir "$dir/obj" -o "V$tb" \
    >"$dir/build.log" 2>&1; then
    fail_row "build failed (no kill), see $dir/build.log"
    continue
  fi
  rc=0
  # Benches carry coverage counters; their data goes beside the run, not into the work tree.
  timeout --kill-after=10 "$RUN_TIMEOUT" "$dir/obj/V$tb" "+TEST=$test" +verilator+rand+reset+2 \
    "+verilator+seed+$seed" "+verilator+coverage+file+$dir/coverage.dat" </dev/null >"$log" 2>&1 \
    || rc=$?
  if [[ "$rc" == 124 || "$rc" == 137 ]]; then
    fail_row "wall-clock time-out after ${RUN_TIMEOUT}s (no kill)"
  elif grep -Eq "$check_text" "$log"; then
    say "KILLED $id $location ($tb.$test seed=$seed): $(grep -Em1 "$check_text" "$log" | cut -c1-160)"
    killed=$((killed + 1))
  elif [[ "$rc" != 0 ]] || grep -q '%Error' "$log" || ! grep -Eq "^PASS $tb\.$test" "$log"; then
    fail_row "run ended with exit code $rc and no check failure (crash, no kill), see $log"
  elif [[ -n "${waiver:-}" ]]; then
    say "WAIVED $id $location ($tb.$test seed=$seed): survives; $waiver"
    waived=$((waived + 1))
  else
    say "SURVIVED $id $location ($tb.$test seed=$seed): the test passes with the fault in"
    survived=$((survived + 1))
  fi
done <"$table"

ran=$((killed + waived + survived + errors))
table_ok=1
if ((rows != 30 || control != 15 || datapath != 15)); then
  say "FAIL table: $rows rows, $control control, $datapath datapath (want 30, 15, 15)"
  table_ok=0
fi
if ((waiver_rows > 2)); then
  say "FAIL table: $waiver_rows waived rows, at most 2 allowed"
  table_ok=0
fi
say "mutants run: $ran of $rows rows (killed, waived, survived or error)"
say "TARGET mutants killed=$killed total=$rows waived=$waived"
passed=$((killed + waived))
failed=$((survived + errors + (1 - table_ok)))
# The equivalence proofs that back the lines the draw passed over, one count each.
if [[ -n "${PASSED_OVER:-}" ]]; then
  while IFS= read -r line; do
    say "$line"
    if [[ "$line" == EQUIV-OK* ]]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
  done < <(bash "$0" --passed-over "$PASSED_OVER" "$out/equiv" 2>&1 || true)
fi
say "$passed passed, $failed failed"
((failed == 0))
