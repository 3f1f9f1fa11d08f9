# OpenOCD peer test of vc_tap_link over remote_bitbang: vestige_clamp first,
# the four internal TAPs declared disabled behind it and enabled through their
# tap-enable events, which write the link register. Expected values come from
# the bench's TAP parameters and the two blocks' specifications.
# Environment: VC_PORT (the model's port), VC_TEST (test name), VC_WORK (stem
# for the run's files).

adapter driver remote_bitbang
remote_bitbang host 127.0.0.1
remote_bitbang port $::env(VC_PORT)
transport select jtag
adapter speed 1000
# TRST* is wired; the bench takes SRST as the chip's power-on reset.
reset_config trst_and_srst separate
gdb_port disabled
tcl_port disabled
telnet_port disabled

set BENCH tb_tl_openocd

# vestige_clamp: specification "Parameters" and "Instructions" (IR 5, capture
# 01 in the two low bits); TAP_LINK on the default extension opcode.
set VC_IDCODE 0x1C1A00CB
set VC_OP_IDCODE 0x01
set VC_OP_BYPASS 0x1F
set OP_TAP_LINK 0x10

# The link register (vc_tap_link specification, "Link register"): 16 bits,
# LINK in bits 7:0, ENABLED in bits 15:8.
set LINK_LEN 16
set N_TAPS 4

# The bench's first four TAPs (the benches' TAP table): IR length, IR capture,
# IDCODE (0: none, the TAP powers up in BYPASS), IDCODE and DATA opcodes, DATA
# register length and reset value.
set TAPS {
  {irlen 4 ircapture 0x1  idcode 0x4BA00477 op_idcode 0xE op_data 0x2  data_len 8  data_reset 0xA5}
  {irlen 3 ircapture 0x5  idcode 0x1A2B3C4D op_idcode 0x1 op_data 0x2  data_len 13 data_reset 0x1234}
  {irlen 7 ircapture 0x55 idcode 0          op_idcode 0x1 op_data 0x11 data_len 1  data_reset 0x1}
  {irlen 5 ircapture 0x19 idcode 0x0F0F1235 op_idcode 0x1 op_data 0xC  data_len 32 data_reset 0xDEADBEEF}
}
# The chip disables this TAP in the disabled_tap test (the bench holds the same).
set DISABLED_TAP 2
set CHIP_ENABLES [expr {$::env(VC_TEST) eq "disabled_tap" ? 0xB : 0xF}]

set failures 0

proc mismatch {what got want} {
  global failures
  echo [format "MISMATCH %s: got 0x%X, expected 0x%X" $what $got $want]
  incr failures
}

proc expect {what got want} {
  if {$got != $want} { mismatch $what $got $want }
}

proc tap_param {index name} {
  global TAPS
  return [dict get [lindex $TAPS $index] $name]
}

proc tap_name {index} { return "link.tap$index" }

# The TAPs OpenOCD has enabled: the chain it scans.
proc enabled_mask {} {
  global N_TAPS
  set mask 0
  for {set index 0} {$index < $N_TAPS} {incr index} {
    if {[jtag tapisenabled [tap_name $index]]} { set mask [expr {$mask | (1 << $index)}] }
  }
  return $mask
}

# Link register scan through vestige_clamp's TAP_LINK; the other enabled TAPs
# are in BYPASS (OpenOCD puts them there). The drscan ends in Run-Test/Idle,
# whose falling edge applies the request. Returns {LINK ENABLED} as captured.
proc link_scan {request} {
  global OP_TAP_LINK LINK_LEN
  irscan vc.tap $OP_TAP_LINK
  set captured [expr {"0x[drscan vc.tap $LINK_LEN $request]"}]
  return [list [expr {$captured & 0xFF}] [expr {($captured >> 8) & 0xFF}]]
}

# The tap-enable and tap-disable events, as a careful debugger writes them:
# read the link register first (writing back the chain OpenOCD has, so that
# nothing changes), refuse a TAP the chip disables (OpenOCD then keeps it
# disabled), then write the new request. LINK must read the chain OpenOCD has.
set event_count 0
proc link_event {index on} {
  global CHIP_ENABLES event_count
  incr event_count
  set before [enabled_mask]
  lassign [link_scan $before] link enabled
  expect "LINK read by the event of [tap_name $index]" $link $before
  expect "ENABLED read by the event of [tap_name $index]" $enabled $CHIP_ENABLES
  if {$on && !(($enabled >> $index) & 1)} {
    return -code error "[tap_name $index] is disabled by the chip"
  }
  if {$on} {
    set request [expr {$before | (1 << $index)}]
  } else {
    set request [expr {$before & ~(1 << $index)}]
  }
  link_scan $request
}

# OpenOCD lists a chain from TDO: its first TAP is the one nearest TDO. The
# chain is TDI -> vestige_clamp -> TAP 0 .. TAP 3 -> TDO, so TAP 3 is declared
# first and vestige_clamp last.
for {set index [expr {$N_TAPS - 1}]} {$index >= 0} {incr index -1} {
  set tap [lindex $TAPS $index]
  set name tap$index
  set args [list link $name -irlen [dict get $tap irlen] \
      -ircapture [dict get $tap ircapture] -irmask [expr {(1 << [dict get $tap irlen]) - 1}] \
      -disable]
  if {[dict get $tap idcode] != 0} { lappend args -expected-id [dict get $tap idcode] }
  jtag newtap {*}$args
  jtag configure link.$name -event tap-enable [list link_event $index 1]
  jtag configure link.$name -event tap-disable [list link_event $index 0]
}
jtag newtap vc tap -irlen 5 -ircapture 0x01 -irmask 0x03 -expected-id $VC_IDCODE

# ---------------------------------------------------------------------------
# Checks of one TAP, the others in BYPASS; IR capture is verified by OpenOCD
# at every irscan against -ircapture/-irmask.
# ---------------------------------------------------------------------------
proc check_idcode {index} {
  set name [tap_name $index]
  if {[tap_param $index idcode] == 0} return
  irscan $name [tap_param $index op_idcode]
  set got [expr {"0x[drscan $name 32 0]"}]
  expect "IDCODE of $name" $got [tap_param $index idcode]
}

proc check_vc_idcode {where} {
  global VC_OP_IDCODE VC_IDCODE
  irscan vc.tap $VC_OP_IDCODE
  set got [expr {"0x[drscan vc.tap 32 0]"}]
  expect "IDCODE of vestige_clamp $where" $got $VC_IDCODE
}

# DR scans of the DATA register: the first reads what it held and writes a
# pattern, the second reads the pattern back and writes it again, so that the
# register ends holding the pattern.
proc data_pattern {index} {
  set len [tap_param $index data_len]
  return [expr {(0x5A3C96E1 ^ ($index * 0x11111111)) & ((1 << $len) - 1)}]
}

proc check_data {index held} {
  set name [tap_name $index]
  set len [tap_param $index data_len]
  irscan $name [tap_param $index op_data]
  set pattern [data_pattern $index]
  set got [expr {"0x[drscan $name $len $pattern]"}]
  expect "DATA of $name" $got $held
  set got [expr {"0x[drscan $name $len $pattern]"}]
  expect "DATA of $name read back" $got $pattern
}

proc enable_all {} {
  global N_TAPS
  for {set index 0} {$index < $N_TAPS} {incr index} { jtag tapenable [tap_name $index] }
}

proc expect_alone {where} {
  global N_TAPS
  expect "TAPs OpenOCD still counts enabled $where" [enabled_mask] 0
  check_vc_idcode $where
  lassign [link_scan 0] link enabled
  expect "LINK $where" $link 0
}

# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
# After init the chain is vestige_clamp alone; every TAP joins through its
# event; the chain's IDCODEs and one DR scan per TAP.
proc test_idcode {} {
  global N_TAPS VC_IDCODE
  expect "IDCODE read at init" [jtag cget vc.tap -idcode] $VC_IDCODE
  expect_alone "after init"
  enable_all
  check_vc_idcode "with every TAP linked"
  for {set index 0} {$index < $N_TAPS} {incr index} { check_idcode $index }
  for {set index 0} {$index < $N_TAPS} {incr index} {
    check_data $index [tap_param $index data_reset]
  }
  lassign [link_scan 0xF] link enabled
  expect "LINK with every TAP linked" $link 0xF
}

# TAPs enabled and disabled one by one in an order unlike the chain's.
proc test_enable_disable {} {
  global N_TAPS
  foreach index {2 0 3} { jtag tapenable [tap_name $index] }
  foreach index {0 3} { check_idcode $index }
  check_data 2 [tap_param 2 data_reset]
  jtag tapdisable [tap_name 0]
  check_idcode 3
  check_data 2 [data_pattern 2]
  jtag tapenable [tap_name 1]
  jtag tapdisable [tap_name 2]
  foreach index {1 3} { check_idcode $index }
  jtag tapenable [tap_name 0]
  foreach index {0 1 3} { check_idcode $index }
  check_data 3 [tap_param 3 data_reset]
  lassign [link_scan 0xB] link enabled
  expect "LINK at the end" $link 0xB
}

# Test-Logic-Reset (OpenOCD's chain examination, which starts with one, and
# the SVF player's STATE RESET) and TRST*: OpenOCD takes every TAP back to
# disabled; the chip must show vestige_clamp alone.
proc test_reset {} {
  global VC_OP_IDCODE
  enable_all
  # The examination reads every IDCODE in the chain and validates the IR
  # captures of the TAPs it expects: vestige_clamp alone.
  if {[catch {jtag arp_init} result]} {
    echo "MISMATCH chain examination after Test-Logic-Reset: $result"
    incr ::failures
  }
  expect_alone "after the chain examination"
  enable_all
  svf_reset
  expect_alone "after Test-Logic-Reset"
  enable_all
  # Linked TAPs passed Test-Logic-Reset with the chain: their DATA reset.
  for {set index 0} {$index < 4} {incr index} { check_data $index [tap_param $index data_reset] }
  adapter assert trst
  adapter deassert trst
  expect_alone "after TRST*"
  enable_all
  for {set index 0} {$index < 4} {incr index} { check_idcode $index }
}

set svf_count 0
proc svf_reset {} {
  global svf_count failures
  incr svf_count
  set name "$::env(VC_WORK).$svf_count.svf"
  set file [open $name w]
  puts $file "STATE RESET;"
  close $file
  if {[catch {svf $name quiet} result]} {
    echo "MISMATCH Test-Logic-Reset: SVF failed: $result"
    incr failures
  }
  file delete $name
}

# A TAP the chip disables is never linked: its event refuses it after reading
# ENABLED, and a request written for it anyway reads back as not linked.
proc test_disabled_tap {} {
  global DISABLED_TAP CHIP_ENABLES
  foreach index {0 1 3} { jtag tapenable [tap_name $index] }
  if {![catch {jtag tapenable [tap_name $DISABLED_TAP]}]} {
    mismatch "tapenable of the disabled TAP succeeded" 1 0
  }
  expect "disabled TAP enabled in OpenOCD" [jtag tapisenabled [tap_name $DISABLED_TAP]] 0
  lassign [link_scan 0xF] link enabled
  expect "LINK before asking for the disabled TAP" $link 0xB
  lassign [link_scan 0xB] link enabled
  expect "LINK after asking for the disabled TAP" $link 0xB
  expect "ENABLED" $enabled $CHIP_ENABLES
  foreach index {0 1 3} { check_idcode $index }
  check_data 3 [tap_param 3 data_reset]
}

set tests {idcode enable_disable reset disabled_tap}

proc run_test {name} {
  global failures BENCH
  set failures 0
  if {[catch {test_$name} result]} {
    echo "MISMATCH $name: script error: $result"
    incr failures
  }
  if {$failures == 0} {
    echo "PASS $BENCH.$name"
    return 1
  }
  echo "FAIL $BENCH.$name: $failures mismatches"
  return 0
}

init

set chosen $::env(VC_TEST)
if {[lsearch -exact $tests $chosen] >= 0} {
  set passed [run_test $chosen]
} else {
  echo "FAIL $BENCH.$chosen: no such test"
  set passed 0
}
if {$passed && $event_count == 0 && $chosen ne "none"} {
  echo "FAIL $BENCH.$chosen: no tap-enable event ran"
  set passed 0
}
if {$passed} { shutdown } else { shutdown error }
