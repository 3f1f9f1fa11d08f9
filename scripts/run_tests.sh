#!/usr/bin/env bash
# Runs every line of the given tests.list files in parallel, one log per run in
# BUILD/logs/, judges each run from its exit code and output, sums the toggle
# target over all runs and closes with the "N passed, N failed" line.
set -euo pipefail

RUN_TIMEOUT=${RUN_TIMEOUT:-600}

if [[ "${1:-}" == "--one" ]]; then
  build=$2 tb=$3 dir=$4 test=$5 seed=$6
  stem="$build/logs/$tb.$test.$seed"
  if [[ ! -f "$build/$tb/built.ok" ]]; then
    echo "bench $tb did not build: see $build/$tb/build.log" >"$stem.log"
    echo 125 >"$stem.rc"
    exit 0
  fi
  # Each run names its own coverage file (used by coverage builds only), so
  # parallel runs never share the default coverage.dat in the working directory.
  cov_arg="+verilator+coverage+file+$stem.coverage.dat"
  # A bench that needs a peer process (OpenOCD) brings its own run.sh.
  if [[ -f "$dir/run.sh" ]]; then
    cmd=(bash "$dir/run.sh" "$build/$tb/V$tb" "$test" "$seed" "$stem" "$cov_arg")
  else
    cmd=("$build/$tb/V$tb" "+TEST=$test" +verilator+rand+reset+2 "+verilator+seed+$seed" "$cov_arg")
  fi
  rc=0
  timeout --kill-after=10 "$RUN_TIMEOUT" "${cmd[@]}" </dev/null >"$stem.log" 2>&1 || rc=$?
  echo "$rc" >"$stem.rc"
  exit 0
fi

build=$1 jobs=$2
shift 2
logs="$build/logs"
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.rc "$logs"/*.dat "$logs"/summary.txt

passed=0 failed=0 known_fail=0 known_pass=0
runs=() problems=()
declare -A tb_dir=()

# Parse every list: "<tb_top> <test> <seed> [known-fail]", # starts a comment.
for list in "$@"; do
  dir=$(dirname "$list")
  lineno=0
  while IFS= read -r line || [[ -n "$line" ]]; do
    lineno=$((lineno + 1))
    line=${line%%#*}
    read -r -a fields <<<"$line" || true
    ((${#fields[@]} == 0)) && continue
    if ((${#fields[@]} < 3 || ${#fields[@]} > 4)) || ! [[ "${fields[2]}" =~ ^[0-9]+$ ]] \
      || { ((${#fields[@]} == 4)) && [[ "${fields[3]}" != known-fail ]]; }; then
      problems+=("$list:$lineno: unparsed line: $line")
      continue
    fi
    tb=${fields[0]}
    if [[ -n "${tb_dir[$tb]:-}" && "${tb_dir[$tb]}" != "$dir" ]]; then
      problems+=("$list:$lineno: bench $tb is also named in ${tb_dir[$tb]}")
      continue
    fi
    tb_dir[$tb]=$dir
    runs+=("$tb $dir ${fields[1]} ${fields[2]} ${fields[3]:-}")
  done <"$list"
done

((${#runs[@]} > 0)) || problems+=("no test runs found in: ${*:-no tests.list files}")

for run in "${runs[@]}"; do
  read -r tb dir test seed _ <<<"$run"
  printf '%s\n' "$tb" "$dir" "$test" "$seed"
done | xargs -r -n 4 -P "$jobs" bash "$0" --one "$build"

summary() { echo "$@" | tee -a "$logs/summary.txt"; }

# Judge each run: exit 0, its own PASS line, and no failure text anywhere.
bad_text='(^|[^[:alnum:]_-])FAIL([^[:alnum:]_]|$)|%Error|%Fatal|Assertion failed'
for run in "${runs[@]}"; do
  read -r tb dir test seed mark <<<"$run"
  stem="$logs/$tb.$test.$seed"
  rc=$(cat "$stem.rc" 2>/dev/null || echo missing)
  reason=""
  if [[ "$test" == all ]]; then pass_re="^PASS $tb\."; else pass_re="^PASS $tb\.$test([[:space:]:]|$)"; fi
  if [[ "$rc" == 125 ]]; then
    reason="bench did not build, see $build/$tb/build.log"
  elif [[ "$rc" == 124 || "$rc" == 137 ]]; then
    reason="wall-clock time-out after ${RUN_TIMEOUT}s"
  elif grep -Eq "$bad_text" "$stem.log"; then
    reason=$(grep -Em1 "$bad_text" "$stem.log")
  elif [[ "$rc" != 0 ]]; then
    reason="exit code $rc"
  elif ! grep -Eq "$pass_re" "$stem.log"; then
    reason="no PASS $tb.$test line"
  fi
  if [[ "$mark" == known-fail ]]; then
    if [[ -n "$reason" ]]; then
      summary "KNOWN-FAIL $tb.$test seed=$seed: $reason"
      known_fail=$((known_fail + 1))
    else
      summary "KNOWN-FAIL-NOW-PASSES $tb.$test seed=$seed"
      known_pass=$((known_pass + 1))
    fi
  elif [[ -n "$reason" ]]; then
    summary "FAIL $tb.$test seed=$seed: $reason (log $stem.log)"
    failed=$((failed + 1))
  else
    summary "PASS $tb.$test seed=$seed"
    passed=$((passed + 1))
  fi
done

for problem in "${problems[@]}"; do
  summary "FAIL $problem"
  failed=$((failed + 1))
done

# Targets: echo every TARGET line; sum the TLR toggle counts and the
# pin-change violations, which every top-level run reports, over all runs.
toggles=0 toggle_lines=0 pin_violations=0 pin_lines=0
for run in "${runs[@]}"; do
  read -r tb dir test seed _ <<<"$run"
  stem="$logs/$tb.$test.$seed"
  [[ -f "$stem.log" ]] || continue
  while IFS= read -r line; do
    if [[ "$line" =~ ^TARGET[[:space:]]+pin_change_violations[[:space:]]+count=([0-9]+)[[:space:]]+limit=0[[:space:]]*$ ]]; then
      pin_violations=$((pin_violations + BASH_REMATCH[1]))
      pin_lines=$((pin_lines + 1))
    elif [[ "$line" =~ ^TARGET[[:space:]]+pin_change_violations ]]; then
      summary "FAIL pin-change target: unparsed line in $stem.log: $line"
      failed=$((failed + 1))
    else
      summary "$line"
    fi
  done < <(grep -E '^TARGET ' "$stem.log" || true)
  while IFS= read -r line; do
    if [[ "$line" =~ ^TLR_TOGGLES[[:space:]]+([0-9]+)[[:space:]]*$ ]]; then
      toggles=$((toggles + BASH_REMATCH[1]))
      toggle_lines=$((toggle_lines + 1))
    else
      summary "FAIL toggle target: unparsed line in $stem.log: $line"
      failed=$((failed + 1))
    fi
  done < <(grep -E '^TLR_TOGGLES' "$stem.log" || true)
done
summary "tlr_toggles: $toggle_lines runs reported a count"
summary "TARGET tlr_toggles total=$toggles limit=0"
if ((toggle_lines == 0)); then
  summary "FAIL target tlr_toggles: no run printed a TLR_TOGGLES line"
  failed=$((failed + 1))
elif ((toggles > 0)); then
  summary "FAIL target tlr_toggles: $toggles toggles across Test-Logic-Reset with persistence on"
  failed=$((failed + 1))
else
  passed=$((passed + 1))
fi

summary "TARGET pin_change_violations total=$pin_violations runs=$pin_lines limit=0"
if ((pin_lines == 0)); then
  summary "FAIL target pin_change_violations: no run reported a count"
  failed=$((failed + 1))
elif ((pin_violations > 0)); then
  summary "FAIL target pin_change_violations: $pin_violations pin changes outside the allowed edges"
  failed=$((failed + 1))
else
  passed=$((passed + 1))
fi

if ((known_fail + known_pass > 0)); then
  summary "known issues run: $known_fail KNOWN-FAIL, $known_pass KNOWN-FAIL-NOW-PASSES (not counted below)"
fi
summary "counted: every run above and the tlr_toggles and pin_change_violations targets"
summary "$passed passed, $failed failed"
((failed == 0))
