#!/usr/bin/env bash
# Runs one OpenOCD peer test: starts the model's remote_bitbang server on
# 127.0.0.1, runs OpenOCD's scan script against it, and ends both.
# Arguments: model binary, test name, seed, file stem for the run's files,
# then any further model plusargs. Another peer bench reuses it with its own
# name and script in VC_BENCH and VC_OPENOCD_SCRIPT.
set -euo pipefail

model=$1 test=$2 seed=$3 stem=$4
shift 4
here=$(dirname "$0")
bench=${VC_BENCH:-openocd}
script=${VC_OPENOCD_SCRIPT:-$here/vc_openocd.tcl}
port_file="$stem.port"
rm -f "$port_file" "$stem".*.svf

command -v openocd >/dev/null || { echo "FAIL $bench.$test: openocd not found"; exit 1; }

"$model" "+TEST=$test" +verilator+rand+reset+2 "+verilator+seed+$seed" \
  "+RBB_PORT_FILE=$port_file" "$@" >"$stem.model.log" 2>&1 &
model_pid=$!

for _ in $(seq 1 300); do
  [[ -s "$port_file" ]] && break
  kill -0 "$model_pid" 2>/dev/null || break
  sleep 0.1
done

openocd_rc=0
if [[ -s "$port_file" ]]; then
  VC_PORT=$(cat "$port_file") VC_TEST=$test VC_WORK=$stem \
    timeout 300 openocd -f "$script" >"$stem.openocd.log" 2>&1 || openocd_rc=$?
else
  echo "FAIL $bench.$test: the model published no port" >"$stem.openocd.log"
  openocd_rc=1
fi

# The model ends when OpenOCD quits or closes the socket; bound the wait.
for _ in $(seq 1 100); do
  kill -0 "$model_pid" 2>/dev/null || break
  sleep 0.1
done
if kill -0 "$model_pid" 2>/dev/null; then
  echo "FAIL $bench.$test: the model did not end after OpenOCD closed"
  kill "$model_pid" 2>/dev/null || true
fi
model_rc=0
wait "$model_pid" || model_rc=$?

echo "=== model ($stem.model.log), exit $model_rc"
cat "$stem.model.log"
echo "=== OpenOCD ($stem.openocd.log), exit $openocd_rc"
cat "$stem.openocd.log"
((model_rc == 0 && openocd_rc == 0))
