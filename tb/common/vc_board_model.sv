`timescale 1ns / 1ps
// Behavioural board around the pads: a regulator whose enable pin trips a supervisor when it
// drops or floats longer than TRIP_NS, an amplifier mute that logs every change and glitch, and a
// converter reset. Every entry goes to a log; the test declares what it expects and calls check().
module vc_board_model #(
    parameter int unsigned NUM_PINS = 32,
    parameter int unsigned REG_EN_PIN = 0,  // regulator enable, active high
    parameter int unsigned MUTE_PIN = 1,  // amplifier mute, high = muted
    parameter int unsigned CONV_RST_PIN = 2,  // converter reset, active low
    parameter realtime TRIP_NS = 2000.0,  // supervisor trip time of the regulator enable
    parameter realtime GLITCH_NS = 10000.0,  // a mute pulse shorter than this is a glitch
    parameter logic MUTE_FLOAT = 1'b0,  // level a floating mute line settles to (pull-down)
    parameter logic CONV_RST_FLOAT = 1'b0  // level a floating converter reset settles to
) (
    input logic [NUM_PINS-1:0] pad_out,
    input logic [NUM_PINS-1:0] pad_oe
);
  // ---------------------------------------------------------------------------------------------
  // API (stable)
  //   arm()                 start logging from the pins' present levels (clears the log)
  //   disarm()              stop logging (while the test power-cycles the block)
  //   clear_log()           empty the log and zero every counter
  //   expect_no_events()    from now on every new entry is unexpected
  //   allow_events()        from now on entries are logged but none is unexpected
  //   expect_mute(level)    from now on a mute level other than level is unexpected; a trip is
  //                         always unexpected unless allow_events() is in force
  //   clear_mute_expectation()
  //   check(tag)            function: prints every unexpected entry, returns their number
  //   dump(tag)             prints the whole log
  //   kind_name(kind)       function: the name of an entry kind given as int (EV_* value)
  //   counters              trip_count reg_drop_count mute_change_count mute_glitch_count
  //                         unmute_unexpected_count conv_change_count unexpected_count
  //   levels                reg_on muted conv_in_reset (logic, X while a pin is unknown)
  //   log                   event_log[$] of board_event_t {time_ns, kind, level, unexpected}
  // ---------------------------------------------------------------------------------------------

  typedef enum int {
    EV_REG_DROP,
    EV_REG_RESTORE,
    EV_REG_TRIP,
    EV_MUTE_CHANGE,
    EV_MUTE_GLITCH,
    EV_MUTE_UNEXPECTED,
    EV_CONV_CHANGE
  } board_event_e;

  typedef struct {
    realtime      time_ns;
    board_event_e kind;
    logic         level;
    bit           unexpected;
  } board_event_t;

  board_event_t    event_log                     [$];
  int unsigned     trip_count = 0;
  int unsigned     reg_drop_count = 0;
  int unsigned     mute_change_count = 0;
  int unsigned     mute_glitch_count = 0;
  int unsigned     unmute_unexpected_count = 0;
  int unsigned     conv_change_count = 0;
  int unsigned     unexpected_count = 0;

  bit              armed = 1'b0;
  bit              strict = 1'b0;
  bit              mute_expected_valid = 1'b0;
  logic            mute_expected_level = 1'b1;

  logic            reg_on;
  logic            muted;
  logic            conv_in_reset;
  logic            last_muted;
  logic            last_reg_on;
  logic            last_conv_in_reset;
  realtime         last_mute_change_ns = 0.0;
  bit              mute_changed_since_arm = 1'b0;
  realtime         reg_drop_ns = 0.0;
  longint unsigned reg_drop_serial = 0;

  // Pin levels seen by the board: a floating pin settles to its pull.
  assign reg_on = pad_oe[REG_EN_PIN] ? pad_out[REG_EN_PIN] : 1'b0;
  assign muted = pad_oe[MUTE_PIN] ? pad_out[MUTE_PIN] : MUTE_FLOAT;
  assign conv_in_reset = !(pad_oe[CONV_RST_PIN] ? pad_out[CONV_RST_PIN] : CONV_RST_FLOAT);

  function automatic void add_entry(input board_event_e kind, input logic level,
                                    input bit unexpected);
    board_event_t entry;
    entry.time_ns = $realtime;
    entry.kind = kind;
    entry.level = level;
    entry.unexpected = unexpected;
    event_log.push_back(entry);
    if (unexpected) unexpected_count++;
  endfunction

  function automatic void clear_log();
    event_log.delete();
    trip_count = 0;
    reg_drop_count = 0;
    mute_change_count = 0;
    mute_glitch_count = 0;
    unmute_unexpected_count = 0;
    conv_change_count = 0;
    unexpected_count = 0;
  endfunction

  function automatic void arm();
    clear_log();
    last_muted = muted;
    last_reg_on = reg_on;
    last_conv_in_reset = conv_in_reset;
    last_mute_change_ns = $realtime;
    mute_changed_since_arm = 1'b0;
    reg_drop_ns = $realtime;
    reg_drop_serial++;
    armed = 1'b1;
    ->arm_event;
  endfunction

  function automatic void disarm();
    armed = 1'b0;
    reg_drop_serial++;
  endfunction

  function automatic void expect_no_events();
    strict = 1'b1;
  endfunction

  function automatic void allow_events();
    strict = 1'b0;
    mute_expected_valid = 1'b0;
  endfunction

  function automatic void expect_mute(input logic level);
    mute_expected_valid = 1'b1;
    mute_expected_level = level;
  endfunction

  function automatic void clear_mute_expectation();
    mute_expected_valid = 1'b0;
  endfunction

  function automatic string entry_text(input board_event_t entry);
    return $sformatf(
        "%0.1f ns %s level=%b%s",
        entry.time_ns,
        entry.kind.name(),
        entry.level,
        entry.unexpected ? " UNEXPECTED" : ""
    );
  endfunction

  function automatic int unsigned check(input string tag);
    int unsigned found = 0;
    foreach (event_log[index]) begin
      if (event_log[index].unexpected) begin
        $display("%s: board: %s", tag, entry_text(event_log[index]));
        found++;
      end
    end
    return found;
  endfunction

  function automatic string kind_name(input int kind);
    board_event_e kind_value;
    kind_value = board_event_e'(kind);
    return kind_value.name();
  endfunction

  function automatic void dump(input string tag);
    foreach (event_log[index]) $display("%s: board: %s", tag, entry_text(event_log[index]));
  endfunction

  // A trip is unexpected unless the test allowed events; so is an X on a watched pin.
  function automatic bit trip_unexpected();
    return strict || mute_expected_valid;
  endfunction

  // Supervisor: the enable must come back within TRIP_NS of its drop, else a power cycle. Every
  // drop from on, every restore, arm() and disarm() start a new serial; a timer whose serial is
  // no longer current has been overtaken and logs nothing.
  event arm_event;

  task automatic trip_timer(input longint unsigned serial);
    #(TRIP_NS);
    if (armed && reg_on !== 1'b1 && serial == reg_drop_serial) begin
      trip_count++;
      add_entry(EV_REG_TRIP, reg_on, trip_unexpected());
    end
  endtask

  always @(reg_on) begin
    if (armed && reg_on !== last_reg_on) begin
      if (reg_on !== 1'b1) begin
        reg_drop_count++;
        add_entry(EV_REG_DROP, reg_on, strict || reg_on === 1'bx);
        if (last_reg_on === 1'b1) begin
          reg_drop_ns = $realtime;
          reg_drop_serial++;
          fork
            trip_timer(reg_drop_serial);
          join_none
        end
      end else begin
        reg_drop_serial++;
        add_entry(EV_REG_RESTORE, reg_on, strict);
      end
      last_reg_on = reg_on;
    end
  end

  // Armed with the enable already off (or unknown): the trip time runs from the arm.
  always @(arm_event) begin
    if (reg_on !== 1'b1) begin
      fork
        trip_timer(reg_drop_serial);
      join_none
    end
  end

  always @(muted) begin
    if (armed && muted !== last_muted) begin
      realtime width;
      width = $realtime - last_mute_change_ns;
      mute_change_count++;
      add_entry(EV_MUTE_CHANGE, muted, strict || muted === 1'bx);
      if (mute_changed_since_arm && width < GLITCH_NS) begin
        mute_glitch_count++;
        add_entry(EV_MUTE_GLITCH, muted, strict || mute_expected_valid);
      end
      if (mute_expected_valid && muted !== mute_expected_level) begin
        if (muted !== 1'b1) unmute_unexpected_count++;
        add_entry(EV_MUTE_UNEXPECTED, muted, 1'b1);
      end
      last_muted = muted;
      last_mute_change_ns = $realtime;
      mute_changed_since_arm = 1'b1;
    end
  end

  always @(conv_in_reset) begin
    if (armed && conv_in_reset !== last_conv_in_reset) begin
      conv_change_count++;
      add_entry(EV_CONV_CHANGE, conv_in_reset, strict || conv_in_reset === 1'bx);
      last_conv_in_reset = conv_in_reset;
    end
  end

endmodule
