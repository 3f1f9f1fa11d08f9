# OpenOCD peer test of vestige-clamp over remote_bitbang: the top-level test
# scenarios driven by an independent JTAG host, every expected value computed
# here from the specification's tables and the bench's fixed patterns.
# Environment: VC_PORT (model's port), VC_TEST (test or "all"), VC_WORK (file stem).

adapter driver remote_bitbang
remote_bitbang host 127.0.0.1
remote_bitbang port $::env(VC_PORT)
transport select jtag
adapter speed 1000
# TRST* is wired; the bench takes SRST as the block's power-on reset.
reset_config trst_and_srst separate
gdb_port disabled
tcl_port disabled
telnet_port disabled

# Specification, "Parameters" and "Instructions": IDCODE default, IR_LEN 5,
# capture 01 in the two low bits.
set IDCODE 0x1C1A00CB
jtag newtap vc tap -irlen 5 -ircapture 0x01 -irmask 0x03 -expected-id $IDCODE
set TAP vc.tap

# Default opcodes, specification "Instructions".
array set OP {
  EXTEST 0x00 IDCODE 0x01 SAMPLE_PRELOAD 0x02 CLAMP 0x03 HIGHZ 0x04
  CLAMP_HOLD 0x08 CLAMP_RELEASE 0x09 INIT_SETUP 0x0A INIT_RUN 0x0B
  IC_RESET 0x0C BYPASS 0x1F
}
# IR capture, specification "TAP timing": {error, busy, persist, 0, 1}.
set IR_CAP_BASE 0x01
set IR_CAP_PERSIST 0x04
set IR_CAP_BUSY 0x08
set IR_CAP_ERROR 0x10

# Default geometry: 32 pins, 8 per ControlR group, 64 program words, 8 fields.
set NUM_PINS 32
set PINS_PER_CTRL 8
set NUM_GROUPS 4
set CMD_DEPTH 64
set FIELD_RESET {0x01 0xFF 0xFF 0x00 0x00 0x00 0x00 0x00}
set FIELD_AMP_CTRL 4

# ENGINE_STATUS, bit 0 first (specification "INIT_RUN engine").
set STATUS_LAYOUT {
  state 3 error 4 pc 6 halt_code 8 fail_word 16
  past_end 1 addr_range 1 rst_busy 1 tck_count 20 reserved 4
}
array set ENG {IDLE 0 RUN 1 WAIT 2 DONE 3 ERROR 4 ABORTED 5}
array set ERR {
  NONE 0 UNLOADED 1 BAD_OPCODE 2 RESERVED 3 FIELD_RANGE 4 GROUP_RANGE 5 PIN_RANGE 6
}

# The bench's fixed patterns (the SystemVerilog wrapper holds the same).
set CORE_OUT 0x5A3C96E1
set CORE_OE 0x5
set BOARD 0xC3A50F69
# The board flips the level of this undriven pin at every IC_RESET pulse;
# reset_pulses counts the pulses that the scans below requested.
set RESET_SENSE_PIN 31
set reset_pulses 0

set failures 0
set test_name ""

proc mismatch {what got want} {
  global failures
  echo [format "MISMATCH %s: got 0x%X, expected 0x%X" $what $got $want]
  incr failures
}

proc expect {what got want} {
  if {$got != $want} { mismatch $what $got $want }
}

proc expect_dict {where got want} {
  foreach {key value} $want {
    expect "$where $key" [dict get $got $key] $value
  }
}

proc hex_values {text} {
  set values {}
  foreach item $text { lappend values [expr {"0x$item"}] }
  return $values
}

# ---------------------------------------------------------------------------
# Command words, specification "INIT_RUN engine": opcode in [15:13].
# ---------------------------------------------------------------------------
proc cmd_halt {code} { expr {(0 << 13) | $code} }
proc cmd_set_field {field value} { expr {(1 << 13) | ($field << 9) | $value} }
proc cmd_wait {count} { expr {(2 << 13) | $count} }
proc cmd_drive {group enable data} { expr {(3 << 13) | ($group << 9) | ($enable << 8) | $data} }
proc cmd_branch {pin expected target} {
  expr {(4 << 13) | ($pin << 7) | ($expected << 6) | $target}
}
proc cmd_pulse_reset {} { expr {5 << 13} }

# ---------------------------------------------------------------------------
# Register scans, bit 0 nearest TDO, each field at most 32 bits.
# ---------------------------------------------------------------------------
proc load {name} {
  global TAP OP
  irscan $TAP $OP($name)
}

# BSR, specification "Boundary register": input cells, output cells, ControlR.
proc bsr_scan {in_cells out_cells ctrl_cells} {
  global TAP NUM_PINS NUM_GROUPS
  return [hex_values [drscan $TAP $NUM_PINS $in_cells $NUM_PINS $out_cells $NUM_GROUPS $ctrl_cells]]
}

proc status_fields {values} {
  global STATUS_LAYOUT
  set status {}
  foreach {name width} $STATUS_LAYOUT value $values { dict set status $name $value }
  return $status
}

proc status_scan {{end_state IDLE}} {
  global TAP STATUS_LAYOUT
  set fields {}
  foreach {name width} $STATUS_LAYOUT { lappend fields $width 0 }
  return [status_fields [hex_values [drscan $TAP {*}$fields -endstate $end_state]]]
}

# INIT_DATA, specification "INIT_DATA register".
proc init_data_scan {field_we prog_we addr word entry fields} {
  global TAP STATUS_LAYOUT
  set scan [list 1 $field_we 1 $prog_we 7 $addr 16 $word 6 $entry]
  foreach value $fields { lappend scan 8 $value }
  foreach {name width} $STATUS_LAYOUT { lappend scan $width 0 }
  set values [hex_values [drscan $TAP {*}$scan]]
  set nfields [llength $fields]
  set captured [dict create field_we [lindex $values 0] prog_we [lindex $values 1] \
      prog_addr [lindex $values 2] prog_word [lindex $values 3] entry_pc [lindex $values 4]]
  dict set captured fields [lrange $values 5 [expr {4 + $nfields}]]
  dict set captured status [status_fields [lrange $values [expr {5 + $nfields}] end]]
  return $captured
}

proc expect_fields {where got want} {
  set index 0
  foreach got_value $got want_value $want {
    expect "$where field $index" $got_value $want_value
    incr index
  }
}

proc write_word {addr word} {
  global FIELD_RESET
  return [init_data_scan 0 1 $addr $word 0 $FIELD_RESET]
}

proc point_at {addr} {
  global FIELD_RESET
  return [init_data_scan 0 0 $addr 0 0 $FIELD_RESET]
}

proc load_program {words} {
  load INIT_SETUP
  set addr 0
  foreach word $words {
    write_word $addr $word
    incr addr
  }
}

# Zero status except the named fields.
proc status_want {args} {
  global STATUS_LAYOUT
  set want {}
  foreach {name width} $STATUS_LAYOUT { dict set want $name 0 }
  foreach {name value} $args { dict set want $name $value }
  return $want
}

# ---------------------------------------------------------------------------
# Board: a driven pad reads its own output, an undriven one the board pattern.
# ---------------------------------------------------------------------------
proc group_mask {enables} {
  global NUM_GROUPS PINS_PER_CTRL
  set mask 0
  for {set group 0} {$group < $NUM_GROUPS} {incr group} {
    if {($enables >> $group) & 1} {
      set mask [expr {$mask | (((1 << $PINS_PER_CTRL) - 1) << ($group * $PINS_PER_CTRL))}]
    }
  }
  return $mask
}

proc pads {out_values enables} {
  global BOARD RESET_SENSE_PIN reset_pulses
  set mask [group_mask $enables]
  set board [expr {$BOARD ^ (($reset_pulses & 1) << $RESET_SENSE_PIN)}]
  return [expr {($out_values & $mask) | ($board & ~$mask & 0xFFFFFFFF)}]
}

proc system_pads {} {
  global CORE_OUT CORE_OE
  return [pads $CORE_OUT $CORE_OE]
}

proc expect_bsr {where got in_cells} {
  global CORE_OUT CORE_OE
  expect "$where input cells" [lindex $got 0] $in_cells
  expect "$where output cells" [lindex $got 1] $CORE_OUT
  expect "$where ControlR cells" [lindex $got 2] $CORE_OE
}

# ---------------------------------------------------------------------------
# SVF: OpenOCD's player starts every file with a Test-Logic-Reset (the
# hold_tlr test depends on it and shows it), then compares TDO under MASK;
# used where the IR capture must be read. A Test-Logic-Reset that a test
# means is written out as STATE RESET all the same.
# ---------------------------------------------------------------------------
set svf_count 0
proc svf_run {what lines} {
  global svf_count failures
  incr svf_count
  set name "$::env(VC_WORK).$svf_count.svf"
  set file [open $name w]
  puts $file "! $what"
  foreach line $lines { puts $file $line }
  close $file
  if {[catch {svf $name quiet} result]} {
    echo "MISMATCH $what: SVF check failed ($name)"
    incr failures
  }
}

proc sir_expect {opcode capture {mask 0x1F}} {
  format "SIR 5 TDI (%02X) TDO (%02X) MASK (%02X);" $opcode $capture $mask
}

proc sdr32_expect {tdi tdo} {
  format "SDR 32 TDI (%08X) TDO (%08X) MASK (FFFFFFFF);" $tdi $tdo
}

# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
proc test_idcode {} {
  global TAP IDCODE
  expect "IDCODE read at init" [jtag cget $TAP -idcode] $IDCODE
  load IDCODE
  set got [hex_values [drscan $TAP 32 0x12345678 32 0]]
  expect "IDCODE register" [lindex $got 0] $IDCODE
  expect "bits through the 32-bit IDCODE register" [lindex $got 1] 0x12345678
  svf_run "IDCODE current after Test-Logic-Reset" [list [sdr32_expect 0 $IDCODE]]
}

# OpenOCD takes an all-ones IR as BYPASS and refuses a drscan of a bypassed
# TAP, so the one-bit register is shifted from SVF.
proc test_bypass {} {
  global OP
  set pattern 0xA5C3F00D
  set lines {}
  foreach opcode [list $OP(BYPASS) 0x07 0x15 0x1E] {
    lappend lines [format "SIR 5 TDI (%02X);" $opcode]
    lappend lines [format "SDR 33 TDI (%09X) TDO (%09X) MASK (1FFFFFFFF);" $pattern \
        [expr {$pattern << 1}]]
  }
  svf_run "BYPASS and unknown opcodes: a one-bit register" $lines
}

proc test_ir_capture {} {
  global OP IR_CAP_BASE IR_CAP_PERSIST
  svf_run "IR capture bits" [list \
      [sir_expect $OP(BYPASS) $IR_CAP_BASE] \
      [sir_expect $OP(SAMPLE_PRELOAD) $IR_CAP_BASE] \
      [format "SIR 5 TDI (%02X);" $OP(CLAMP_HOLD)] \
      [sir_expect $OP(CLAMP_HOLD) [expr {$IR_CAP_BASE | $IR_CAP_PERSIST}]] \
      [format "SIR 5 TDI (%02X);" $OP(CLAMP_RELEASE)] \
      [sir_expect $OP(BYPASS) $IR_CAP_BASE]]
}

proc test_hold_tlr {} {
  global OP IDCODE IR_CAP_BASE IR_CAP_PERSIST
  set held 0x0F0F3355
  load SAMPLE_PRELOAD
  expect_bsr "SAMPLE before hold" [bsr_scan 0 $held 0xF] [system_pads]
  load CLAMP_HOLD
  svf_run "Test-Logic-Reset with the hold on, then IDCODE" [list \
      [sdr32_expect 0 $IDCODE] \
      [sir_expect $OP(IDCODE) [expr {$IR_CAP_BASE | $IR_CAP_PERSIST}]]]
  load SAMPLE_PRELOAD
  expect_bsr "SAMPLE after Test-Logic-Reset, pins held" [bsr_scan 0 $held 0xF] [pads $held 0xF]
  load CLAMP_RELEASE
  svf_run "released, then Test-Logic-Reset" \
      [list "STATE RESET;" [sir_expect $OP(BYPASS) $IR_CAP_BASE]]
  load SAMPLE_PRELOAD
  expect_bsr "SAMPLE after release" [bsr_scan 0 $held 0xF] [system_pads]
}

proc test_trst {} {
  global OP IDCODE IR_CAP_BASE
  load CLAMP_HOLD
  adapter assert trst
  adapter deassert trst
  svf_run "TRST* clears persistence" [list \
      [sdr32_expect 0 $IDCODE] \
      [sir_expect $OP(BYPASS) $IR_CAP_BASE]]
}

proc test_sample {} {
  global TAP NUM_PINS NUM_GROUPS
  load SAMPLE_PRELOAD
  expect_bsr "SAMPLE" [bsr_scan 0x12345678 0x9ABCDEF0 0x3] [system_pads]
  # Register length: the first 8 bits shifted in come out after 72 bits.
  set got [hex_values [drscan $TAP $NUM_PINS 0x000000C5 $NUM_PINS 0 $NUM_GROUPS 0 8 0]]
  expect "SAMPLE again, input cells" [lindex $got 0] [system_pads]
  expect "bits through the boundary register" [lindex $got 3] 0xC5
}

proc test_extest {} {
  global TAP
  set first 0x0F0F3355
  set second 0xF0F0CCAA
  load SAMPLE_PRELOAD
  expect_bsr "PRELOAD" [bsr_scan 0 $first 0x6] [system_pads]
  load EXTEST
  expect_bsr "EXTEST, preloaded vector" [bsr_scan 0 $second 0x9] [pads $first 0x6]
  expect_bsr "EXTEST, second vector" [bsr_scan 0 $second 0x9] [pads $second 0x9]
  load CLAMP
  expect_bypass_dr "CLAMP"
  load EXTEST
  expect_bsr "EXTEST after CLAMP" [bsr_scan 0 $second 0x9] [pads $second 0x9]
}

proc test_init_setup {} {
  global FIELD_RESET CMD_DEPTH
  load INIT_SETUP
  set got [point_at 0]
  expect_dict "after reset" $got {field_we 0 prog_we 0 prog_addr 0 prog_word 0 entry_pc 0}
  expect_fields "after reset" [dict get $got fields] $FIELD_RESET
  expect_dict "after reset status" [dict get $got status] [status_want]
  set program {0 0x1234 1 0xBEEF 2 0x0F0F 63 0x8001}
  set previous 0
  set previous_word 0x1234
  foreach {addr word} $program {
    set got [write_word $addr $word]
    if {$addr != 0} {
      expect_dict "write $addr readback" $got [list prog_addr $previous prog_word $previous_word]
    }
    set previous $addr
    set previous_word $word
  }
  # A write at CMD_DEPTH stores nothing and sets the sticky addr_range flag.
  write_word $CMD_DEPTH 0x7777
  set reads {0 0x1234 1 0xBEEF 2 0x0F0F 63 0x8001 5 0}
  set previous $CMD_DEPTH
  set previous_word 0
  foreach {addr word} $reads {
    set got [point_at $addr]
    expect_dict "read pointer $previous" $got [list prog_addr $previous prog_word $previous_word]
    expect_dict "read pointer $previous status" [dict get $got status] [status_want addr_range 1]
    set previous $addr
    set previous_word $word
  }
  set fields {0x11 0x22 0x33 0x44 0x55 0x66 0x77 0x80}
  init_data_scan 1 0 0 0 7 $fields
  set got [point_at 0]
  expect_dict "fields written" $got {entry_pc 7}
  expect_fields "fields written" [dict get $got fields] $fields
  # Test-Logic-Reset keeps fields and ENTRY_PC and resets the readback
  # pointer, left at 2 here so that the reset shows.
  point_at 2
  svf_run "Test-Logic-Reset" {"STATE RESET;"}
  load INIT_SETUP
  set got [point_at 0]
  expect_dict "after Test-Logic-Reset" $got {prog_addr 0 prog_word 0x1234 entry_pc 7}
  expect_fields "after Test-Logic-Reset" [dict get $got fields] $fields
}

proc test_init_run {} {
  global BOARD FIELD_RESET FIELD_AMP_CTRL ENG OP IR_CAP_BASE IR_CAP_BUSY
  # Branch on a pin of an undriven group: it reads the board pattern.
  set pin 28
  set level [expr {($BOARD >> $pin) & 1}]
  set program [list \
      [cmd_set_field $FIELD_AMP_CTRL 0x3C] \
      [cmd_wait 5] \
      [cmd_drive 1 1 0xA5] \
      [cmd_branch $pin $level 5] \
      [cmd_halt 0xEE] \
      [cmd_halt 0x42]]
  load_program $program
  load INIT_RUN
  # The arm is at Update-IR; runtest 3 and the step out of Run-Test/Idle at
  # the start of the DR scan are 4 engine ticks: SET_FIELD, then 3 of WAIT 5.
  runtest 3
  expect_dict "during WAIT" [status_scan] [status_want state $ENG(WAIT) pc 1 tck_count 4]
  # Straight on: 1 + (1 + 5) + 1 + 1 + 1 ticks, a taken branch costs nothing.
  runtest 20
  set done [status_want state $ENG(DONE) pc 5 halt_code 0x42 tck_count 10]
  expect_dict "after the run" [status_scan] $done
  load EXTEST
  expect_bsr "EXTEST after DRIVE" [bsr_scan 0 0 0] [pads 0x0000A500 0x2]
  load INIT_SETUP
  set got [point_at 0]
  expect_dict "status segment" [dict get $got status] $done
  set fields $FIELD_RESET
  lset fields $FIELD_AMP_CTRL 0x3C
  expect_fields "after SET_FIELD" [dict get $got fields] $fields
  # Re-armed program inside one SVF (after its Test-Logic-Reset): busy in the
  # IR capture three ticks into the run.
  svf_run "engine busy in the IR capture" [list \
      [format "SIR 5 TDI (%02X);" $OP(INIT_RUN)] \
      "RUNTEST 3 TCK;" \
      [sir_expect $OP(INIT_RUN) [expr {$IR_CAP_BASE | $IR_CAP_BUSY}]]]
  # Loading another instruction aborts a running program and keeps its status:
  # the arm, then 3 ticks (runtest 2 and the step out of Run-Test/Idle):
  # SET_FIELD, the WAIT's decode, one count.
  load INIT_RUN
  runtest 2
  load BYPASS
  load INIT_SETUP
  expect_dict "aborted by BYPASS" [dict get [point_at 0] status] \
      [status_want state $ENG(ABORTED) pc 1 tck_count 3]
}

proc test_init_error {} {
  global FIELD_RESET FIELD_AMP_CTRL ENG ERR OP IR_CAP_BASE IR_CAP_ERROR CMD_DEPTH
  set bad_opcode 0xC000
  set reserved_bit [cmd_halt 0x100]
  load_program [list [cmd_set_field $FIELD_AMP_CTRL 0x11] $bad_opcode [cmd_halt 0] $reserved_bit]
  load INIT_RUN
  runtest 10
  # The tick that hits the error is counted: SET_FIELD, then the bad word.
  expect_dict "bad opcode" [status_scan] [status_want state $ENG(ERROR) error $ERR(BAD_OPCODE) \
      pc 1 fail_word $bad_opcode tck_count 2]
  svf_run "engine error in the IR capture" [list \
      [sir_expect $OP(INIT_SETUP) [expr {$IR_CAP_BASE | $IR_CAP_ERROR}]]]
  load INIT_SETUP
  set got [point_at 0]
  set fields $FIELD_RESET
  lset fields $FIELD_AMP_CTRL 0x11
  expect_fields "field written before the error" [dict get $got fields] $fields
  # Out-of-range indices at the default geometry: field 8, group 4, pin 32.
  set bad_field [cmd_set_field 8 0]
  set bad_group [cmd_drive 4 1 0]
  set bad_pin [cmd_branch 32 0 0]
  foreach {addr word} [list 4 $bad_field 5 $bad_group 6 $bad_pin] { write_word $addr $word }
  foreach {entry error word} [list 3 $ERR(RESERVED) $reserved_bit 10 $ERR(UNLOADED) 0 \
      4 $ERR(FIELD_RANGE) $bad_field 5 $ERR(GROUP_RANGE) $bad_group 6 $ERR(PIN_RANGE) $bad_pin] {
    load INIT_SETUP
    init_data_scan 1 0 0 0 $entry $fields
    load INIT_RUN
    runtest 5
    expect_dict "entry $entry" [status_scan] \
        [status_want state $ENG(ERROR) error $error pc $entry fail_word $word tck_count 1]
  }
  # Running past the last word is an implicit HALT with the past_end flag.
  load INIT_SETUP
  write_word [expr {$CMD_DEPTH - 1}] [cmd_set_field $FIELD_AMP_CTRL 0x22]
  init_data_scan 1 0 0 0 [expr {$CMD_DEPTH - 1}] $fields
  load INIT_RUN
  runtest 5
  expect_dict "past the last word" [status_scan] \
      [status_want state $ENG(DONE) pc [expr {$CMD_DEPTH - 1}] past_end 1 tck_count 1]
}

# The article's PRELOAD between two EXTEST runs: without the hold, loading
# SAMPLE/PRELOAD hands the pins back to system logic between the two vectors;
# with CLAMP_HOLD they keep the first vector until the PRELOAD's Update-DR.
proc test_preload_extest {} {
  set first 0x0F0F3355
  set second 0x33CC55AA
  load SAMPLE_PRELOAD
  bsr_scan 0 $first 0xF
  load EXTEST
  expect_bsr "EXTEST, first vector" [bsr_scan 0 $second 0xA] [pads $first 0xF]
  load SAMPLE_PRELOAD
  expect_bsr "PRELOAD without hold: pins on system logic" [bsr_scan 0 $first 0x5] [system_pads]
  load EXTEST
  expect_bsr "EXTEST after PRELOAD" [bsr_scan 0 $second 0xA] [pads $first 0x5]
  load CLAMP_HOLD
  load SAMPLE_PRELOAD
  expect_bsr "PRELOAD with hold: pins kept" [bsr_scan 0 $first 0x5] [pads $second 0xA]
  expect_bsr "PRELOAD with hold: its Update-DR loads the pins" [bsr_scan 0 $first 0x5] \
      [pads $first 0x5]
  load EXTEST
  expect_bsr "EXTEST after the held PRELOAD" [bsr_scan 0 $second 0xA] [pads $first 0x5]
  load CLAMP_RELEASE
  svf_run "released, then Test-Logic-Reset" {"STATE RESET;"}
  load SAMPLE_PRELOAD
  expect_bsr "after the release" [bsr_scan 0 0 0] [system_pads]
}

# TRST* with the TAP in Shift-DR in the middle of a program: the engine, the
# pins and the fields are reset, the program store keeps the program.
proc test_trst_program {} {
  global FIELD_RESET FIELD_AMP_CTRL ENG
  set wait_ticks 200
  load_program [list [cmd_set_field $FIELD_AMP_CTRL 0x5A] [cmd_wait $wait_ticks] [cmd_halt 0x77]]
  load INIT_RUN
  runtest 10
  # 11 ticks (runtest 10 and the step out of Run-Test/Idle): SET_FIELD, the
  # WAIT's decode and 9 of its count. The scan stops in Pause-DR.
  expect_dict "mid-program" [status_scan DRPAUSE] [status_want state $ENG(WAIT) pc 1 tck_count 11]
  pathmove DRPAUSE DREXIT2 DRSHIFT
  adapter assert trst
  adapter deassert trst
  load INIT_SETUP
  set got [point_at 0]
  expect_dict "after TRST*" $got {prog_addr 0 entry_pc 0}
  expect_fields "after TRST*" [dict get $got fields] $FIELD_RESET
  expect_dict "after TRST* status" [dict get $got status] [status_want]
  load SAMPLE_PRELOAD
  expect_bsr "after TRST*, pins on system logic" [bsr_scan 0 0 0] [system_pads]
  load INIT_RUN
  runtest [expr {$wait_ticks + 10}]
  expect_dict "the kept program, run again" [status_scan] \
      [status_want state $ENG(DONE) pc 2 halt_code 0x77 tck_count [expr {$wait_ticks + 3}]]
}

# The board-restart ending: pins parked and held across Test-Logic-Reset,
# CLAMP_RELEASE, IC_RESET with the pins still clamped, then Test-Logic-Reset
# returns them to system logic. Then one pulse from the engine's PULSE_RESET.
proc test_board_restart {} {
  global reset_pulses ENG
  set parked 0x00FF00F0
  load SAMPLE_PRELOAD
  bsr_scan 0 $parked 0x3
  load CLAMP_HOLD
  svf_run "Test-Logic-Reset with the hold on" {"STATE RESET;"}
  load SAMPLE_PRELOAD
  expect_bsr "parked across Test-Logic-Reset" [bsr_scan 0 $parked 0x3] [pads $parked 0x3]
  load CLAMP_RELEASE
  load IC_RESET
  incr reset_pulses
  load EXTEST
  expect_bsr "IC_RESET pulsed, pins still parked" [bsr_scan 0 $parked 0x3] [pads $parked 0x3]
  svf_run "Test-Logic-Reset after the restart" {"STATE RESET;"}
  load SAMPLE_PRELOAD
  expect_bsr "system logic after the restart" [bsr_scan 0 0 0] [system_pads]
  load_program [list [cmd_pulse_reset] [cmd_halt 0x01]]
  load INIT_RUN
  # Long enough for the pulse to cross and end, so rst_busy reads 0.
  runtest 40
  incr reset_pulses
  expect_dict "PULSE_RESET run" [status_scan] \
      [status_want state $ENG(DONE) pc 1 halt_code 0x01 tck_count 2]
  load EXTEST
  expect_bsr "after PULSE_RESET" [bsr_scan 0 0 0] [pads 0 0]
}

# A one-bit BYPASS register behind the current instruction: the captured 0
# comes out first, then the bits shifted in, one TCK late.
proc expect_bypass_dr {where} {
  global TAP
  set pattern 0x80000001
  set got [hex_values [drscan $TAP 32 $pattern 1 0]]
  expect "$where selects BYPASS" [lindex $got 0] [expr {($pattern << 1) & 0xFFFFFFFF}]
  expect "$where selects BYPASS, last bit" [lindex $got 1] [expr {$pattern >> 31}]
}

# HIGHZ turns every driver off; with the hold on, that state survives
# SAMPLE/PRELOAD and Test-Logic-Reset, and CLAMP_RELEASE drives the update
# stage again.
proc test_highz {} {
  set vector 0x3C5AA5C3
  load SAMPLE_PRELOAD
  bsr_scan 0 $vector 0xF
  load CLAMP_HOLD
  expect_bypass_dr "CLAMP_HOLD"
  load HIGHZ
  expect_bypass_dr "HIGHZ"
  load SAMPLE_PRELOAD
  expect_bsr "HIGHZ held: drivers off" [bsr_scan 0 $vector 0xF] [pads $vector 0]
  svf_run "Test-Logic-Reset with the hold on" {"STATE RESET;"}
  load SAMPLE_PRELOAD
  expect_bsr "HIGHZ held across Test-Logic-Reset" [bsr_scan 0 $vector 0xF] [pads $vector 0]
  load CLAMP_RELEASE
  expect_bypass_dr "CLAMP_RELEASE"
  load EXTEST
  expect_bsr "released: the update stage drives" [bsr_scan 0 $vector 0xF] [pads $vector 0xF]
  svf_run "released, then Test-Logic-Reset" {"STATE RESET;"}
  load SAMPLE_PRELOAD
  expect_bsr "system logic after the release" [bsr_scan 0 0 0] [system_pads]
}

set tests {idcode bypass ir_capture hold_tlr trst sample extest init_setup init_run init_error
  preload_extest trst_program board_restart highz}

proc run_test {name} {
  global failures test_name
  set test_name $name
  set failures 0
  if {[catch {test_$name} result]} {
    echo "MISMATCH $name: script error: $result"
    incr failures
  }
  if {$failures == 0} {
    echo "PASS openocd.$name"
    return 1
  }
  echo "FAIL openocd.$name: $failures mismatches"
  return 0
}

init

set chosen $::env(VC_TEST)
set all_passed 1
if {$chosen eq "all"} {
  foreach name $tests {
    # Power-on reset of the block between tests (SRST is its POR here).
    adapter assert srst
    adapter assert trst
    adapter deassert srst
    adapter deassert trst
    set reset_pulses 0
    if {![run_test $name]} { set all_passed 0 }
  }
} elseif {[lsearch -exact $tests $chosen] >= 0} {
  set all_passed [run_test $chosen]
} else {
  echo "FAIL openocd.$chosen: no such test"
  set all_passed 0
}

if {$all_passed} { shutdown } else { shutdown error }
