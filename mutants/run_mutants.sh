#!/usr/bin/env bash
# Runs the mutant table: each row's one-line fault is applied to a copy of rtl/,
# the row's bench is built against that copy and the row's test is run on it.
# Rows run side by side (MUTANT_JOBS at a time, one Verilator job each); the
# report lists them in table order.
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

JOBS=${MUTANT_JOBS:-$(nproc 2>/dev/null || echo 2)}

# One equivalence proof: TASK CLASS LOCATION OLD NEW EXPECT OUT; prints its result line.
equiv_one() {
  local task=$1 location=$3 old=$4 new=$5 expect=$6 out=$7 file result
  file=${location%%:*}
  mkdir -p "$out/$task"
  cp "$file" "$out/$task/vc_engine_gate.sv"
  if ! apply_edit "$out/$task/vc_engine_gate.sv" "${location##*:}" "$old" "$new" >/dev/null \
    || ! apply_edit "$out/$task/vc_engine_gate.sv" 4 "module vc_engine" "module vc_engine_gate" \
      >/dev/null; then
    echo "FAIL equivalence $task $location: edit not applied"
    return 0
  fi
  # The proof reads the edited copy from this run's folder (@EQUIV_DIR@ in the .sby).
  sed -e "s#@EQUIV_DIR@#$out#g" mutants/equiv_engine.sby >"$out/$task/equiv_engine.sby"
  (cd mutants && timeout 900 sby -f -d "$out/sby_$task" "$out/$task/equiv_engine.sby" "$task") \
    >"$out/$task.log" 2>&1 || true
  result=$(grep -oE 'DONE \((PASS|FAIL)' "$out/$task.log" | grep -oE 'PASS|FAIL' || echo ERROR)
  if [[ "$result" == "$expect" ]]; then
    echo "EQUIV-OK $task $location: proof $result as expected"
  else
    echo "FAIL equivalence $task $location: proof $result, expected $expect (see $out/$task.log)"
  fi
}

if [[ "${1:-}" == --equiv-one ]]; then
  shift
  equiv_one "$@"
  exit 0
fi

if [[ "${1:-}" == --passed-over ]]; then
  table=$2 out=$3
  mkdir -p "$out"
  out=$(realpath "$out")
  export EQUIV_OUT=$out
  rows=()
  while IFS=$'\t' read -r task class location old new expect || [[ -n "$task" ]]; do
    [[ -z "$task" || "$task" == \#* ]] && continue
    rows+=("$task" "$class" "$location" "$old" "$new" "$expect")
  done <"$table"
  ((${#rows[@]} > 0)) || { echo "FAIL equivalence: no rows in $table"; exit 1; }
  printf '%s\0' "${rows[@]}" | xargs -0 -n 6 -P "$JOBS" sh -c \
    'bash "$0" --equiv-one "$@" "$EQUIV_OUT" > "$EQUIV_OUT/$1.result"' "$0" \
    2>/dev/null || true
  status=0
  for ((i = 0; i < ${#rows[@]}; i += 6)); do
    task=${rows[i]}
    line=$(cat "$out/$task.result" 2>/dev/null || echo "FAIL equivalence $task: no result")
    echo "$line"
    [[ "$line" == EQUIV-OK* ]] || status=1
  done
  exit $status
fi

# Failure text of the test conventions; a kill needs one of these in the log.
check_text='(^|[^[:alnum:]_-])FAIL([^[:alnum:]_]|$)|Assertion failed'

# One row: ID CLASS LOCATION OLD NEW TB TEST SEED WAIVER BENCH OUT; writes OUT/ID/result, one line.
row_one() {
  local id=$1 location=$3 old=$4 new=$5 tb=$6 test=$7 seed=$8 waiver=$9 bench=${10} out=${11}
  local file=${location%%:*} dir=$out/$id rc=0 result
  local -a vl_cmd
  read -r -a vl_cmd <<<"${VL_CMD:?VL_CMD not set}"
  rm -rf "$dir"
  mkdir -p "$dir"
  result() { echo "$*" >"$dir/result"; }
  cp -r rtl "$dir/rtl"
  sed -e "s:^rtl/:$dir/rtl/:" rtl/files.f >"$dir/rtl/files.f"
  if ! apply_edit "$dir/$file" "${location##*:}" "$old" "$new" >"$dir/edit.log" 2>&1; then
    result "ERROR $id $location ($tb.$test seed=$seed): edit not applied: $(tail -n 1 "$dir/edit.log")"
    return 0
  fi
  if diff -q "$file" "$dir/$file" >/dev/null; then
    result "ERROR $id $location ($tb.$test seed=$seed): edit changed nothing"
    return 0
  fi
  diff "$file" "$dir/$file" >"$dir/mutant.diff" || true
  if ! timeout --kill-after=30 "$BUILD_TIMEOUT" "${vl_cmd[@]}" -f "$dir/rtl/files.f" \
    tb/checkers/*.sv -f "$bench/files.f" --top-module "$tb" -Mdir "$dir/obj" -o "V$tb" \
    >"$dir/build.log" 2>&1; then
    result "ERROR $id $location ($tb.$test seed=$seed): build failed (no kill), see $dir/build.log"
    return 0
  fi
  # Benches carry coverage counters; their data goes beside the run, not into the work tree.
  timeout --kill-after=10 "$RUN_TIMEOUT" "$dir/obj/V$tb" "+TEST=$test" +verilator+rand+reset+2 \
    "+verilator+seed+$seed" "+verilator+coverage+file+$dir/coverage.dat" </dev/null \
    >"$dir/run.log" 2>&1 || rc=$?
  # The object files are large and no longer needed once the run is judged.
  rm -rf "$dir/obj"
  if [[ "$rc" == 124 || "$rc" == 137 ]]; then
    result "ERROR $id $location ($tb.$test seed=$seed): wall-clock time-out after ${RUN_TIMEOUT}s (no kill)"
  elif grep -Eq "$check_text" "$dir/run.log"; then
    result "KILLED $id $location ($tb.$test seed=$seed): $(grep -Em1 "$check_text" "$dir/run.log" | cut -c1-160)"
  elif [[ "$rc" != 0 ]] || grep -q '%Error' "$dir/run.log" \
    || ! grep -Eq "^PASS $tb\.$test" "$dir/run.log"; then
    result "ERROR $id $location ($tb.$test seed=$seed): run ended with exit code $rc and no check failure (crash, no kill), see $dir/run.log"
  elif [[ -n "$waiver" ]]; then
    result "WAIVED $id $location ($tb.$test seed=$seed): survives; $waiver"
  else
    result "SURVIVED $id $location ($tb.$test seed=$seed): the test passes with the fault in"
  fi
}

# One baseline run of an unmutated bench: TB TEST SEED OUT_STEM; writes OUT_STEM.result.
baseline_one() {
  local tb=$1 test=$2 seed=$3 stem=$4 verdict=fail
  if [[ -x $BASE_BUILD/$tb/V$tb && -f $BASE_BUILD/$tb/built.ok ]] \
    && timeout --kill-after=10 "$RUN_TIMEOUT" "$BASE_BUILD/$tb/V$tb" "+TEST=$test" \
      +verilator+rand+reset+2 "+verilator+seed+$seed" "+verilator+coverage+file+$stem.dat" \
      </dev/null >"$stem.log" 2>&1 \
    && ! grep -Eq "$check_text|%Error|%Fatal" "$stem.log" \
    && grep -Eq "^PASS $tb\.$test([[:space:]:]|$)" "$stem.log"; then
    verdict=pass
  fi
  echo "$verdict" >"$stem.result"
}

RUN_TIMEOUT=${RUN_TIMEOUT:-900}
BUILD_TIMEOUT=${BUILD_TIMEOUT:-1800}
BASE_BUILD=${BASE_BUILD:-build}
export RUN_TIMEOUT BUILD_TIMEOUT BASE_BUILD

case "${1:-}" in
  --row)
    shift
    row_one "$@"
    exit 0
    ;;
  --baseline)
    shift
    baseline_one "$@"
    exit 0
    ;;
esac

table=$1 out=$2
shift 2
only=" $* "
mkdir -p "$out"
out=$(realpath "$out")
# Read a copy, so that an edit of the table during a run cannot shift its rows.
cp "$table" "$out/table.tsv"
table=$out/table.tsv
summary="$out/summary.txt"
: >"$summary"
say() { echo "$@" | tee -a "$summary"; }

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

rows=0 control=0 datapath=0 waiver_rows=0
ids=() row_args=() setup_errors=()
declare -A bench_of=() baseline=() keys_wanted=()

while IFS=$'\t' read -r id class location old new tb test seed waiver || [[ -n "$id" ]]; do
  [[ -z "$id" || "$id" == \#* ]] && continue
  rows=$((rows + 1))
  [[ "$class" == control ]] && control=$((control + 1))
  [[ "$class" == datapath ]] && datapath=$((datapath + 1))
  [[ -n "${waiver:-}" ]] && waiver_rows=$((waiver_rows + 1))
  [[ "$only" != "  " && "$only" != *" $id "* ]] && continue
  ids+=("$id")
  if ! bench=$(bench_dir "$tb" "$test" "$seed"); then
    setup_errors+=("$id")
    echo "ERROR $id $location ($tb.$test seed=$seed): no tests.list line '$tb $test $seed' (known-fail lines do not count)" \
      >"$out/$id.setup"
    continue
  fi
  bench_of[$id]=$bench
  keys_wanted["$tb $test $seed"]=1
  row_args+=("$id" "$class" "$location" "$old" "$new" "$tb" "$test" "$seed" "${waiver:-}" "$bench")
done <"$table"

# Baselines: each test must pass on the unmutated RTL, or its failure on a copy means nothing.
# A pass of the same bench, test and seed in this build's make test logs, newer than the bench
# build, is that run already; the others run here, side by side.
mkdir -p "$out/baseline"
to_run=()
for key in "${!keys_wanted[@]}"; do
  read -r tb test seed <<<"$key"
  log=$BASE_BUILD/logs/$tb.$test.$seed.log
  if [[ -f $BASE_BUILD/logs/summary.txt && -f $log && -f $BASE_BUILD/$tb/built.ok \
    && $log -nt $BASE_BUILD/$tb/built.ok ]] \
    && grep -qxF "PASS $tb.$test seed=$seed" "$BASE_BUILD/logs/summary.txt"; then
    baseline[$key]="pass (make test run, $log)"
  else
    to_run+=("$tb" "$test" "$seed" "$out/baseline/$tb.$test.$seed")
  fi
done
if ((${#to_run[@]} > 0)); then
  printf '%s\0' "${to_run[@]}" | xargs -0 -n 4 -P "$JOBS" bash "$0" --baseline
  for ((i = 0; i < ${#to_run[@]}; i += 4)); do
    key="${to_run[i]} ${to_run[i + 1]} ${to_run[i + 2]}"
    verdict=$(cat "${to_run[i + 3]}.result" 2>/dev/null || echo fail)
    [[ "$verdict" == pass ]] && baseline[$key]="pass (run here, ${to_run[i + 3]}.log)" \
      || baseline[$key]=fail
  done
fi
reused=0
for key in "${!baseline[@]}"; do [[ "${baseline[$key]}" == *"make test run"* ]] && reused=$((reused + 1)); done
say "baselines: ${#keys_wanted[@]} distinct tests, $reused taken from this build's make test runs"

# Rows whose baseline passed run side by side; the others are errors.
run_args=()
for ((i = 0; i < ${#row_args[@]}; i += 10)); do
  id=${row_args[i]} key="${row_args[i + 5]} ${row_args[i + 6]} ${row_args[i + 7]}"
  if [[ "${baseline[$key]:-fail}" != pass* ]]; then
    echo "ERROR $id ${row_args[i + 2]} (${row_args[i + 5]}.${row_args[i + 6]} seed=${row_args[i + 7]}): test does not pass on the unmutated RTL ($BASE_BUILD/${row_args[i + 5]})" \
      >"$out/$id.setup"
    continue
  fi
  rm -f "$out/$id.setup"
  run_args+=("${row_args[@]:i:10}" "$out")
done
start=$SECONDS
if ((${#run_args[@]} > 0)); then
  printf '%s\0' "${run_args[@]}" | xargs -0 -n 11 -P "$JOBS" bash "$0" --row
fi
say "mutant rows: $((${#run_args[@]} / 11)) built and run, $JOBS at a time, in $((SECONDS - start)) s"

killed=0 waived=0 survived=0 errors=0
for id in "${ids[@]}"; do
  if [[ -f $out/$id.setup ]]; then
    line=$(cat "$out/$id.setup")
  else
    line=$(cat "$out/$id/result" 2>/dev/null || echo "ERROR $id: the row left no result")
  fi
  say "$line"
  case "$line" in
    KILLED*) killed=$((killed + 1)) ;;
    WAIVED*) waived=$((waived + 1)) ;;
    SURVIVED*) survived=$((survived + 1)) ;;
    *) errors=$((errors + 1)) ;;
  esac
done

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
