#!/usr/bin/env bash
# Runs one OpenOCD peer test of the linking module through the first block's
# peer runner (remote_bitbang on 127.0.0.1), with this bench's name and script.
set -euo pipefail
here=$(dirname "$0")
VC_BENCH=tb_tl_openocd VC_OPENOCD_SCRIPT="$here/vc_tl_openocd.tcl" \
  exec bash "$here/../../openocd/run.sh" "$@"
