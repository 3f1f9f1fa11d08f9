`timescale 1ns / 1ps
// Bound checker of the sequencing rule of the pad-side functions: of the TCK-side inputs of one
// pad function (Mode, HighZ, the update value, the ControlR preset) or of one pad-side cell, at
// most one changes in one time step, that is at one TCK edge or at one TRST*/POR event.

// Run totals over every instance, printed once per boundary register by vc_pad_fn_report.
package vc_pad_fn_count_pkg;
  longint unsigned input_events = 0;
  longint unsigned violations = 0;
endpackage

module vc_pad_fn_checker #(
    parameter int unsigned INPUTS = 2,
    // Comma-separated names of the inputs, most significant first, for the messages.
    parameter string INPUT_NAMES = "mode,update",
    // 1: the two lowest inputs are a ControlR update flop and its preset_n. The preset landing
    // (preset_n falls and the flop takes PRESET_VALUE, or already holds it) is one event, the
    // preset acting on the update value. Its release alone changes no input of the pad function
    // (the update value stays) and is no event; a release in the step of an update load is two.
    parameter bit PRESET_PAIR = 1'b0,
    parameter logic PRESET_VALUE = 1'b0,
    // 1 only in a probe run: a violation is counted and named, not fatal.
    parameter bit PROBE = 1'b0
) (
    input logic [INPUTS-1:0] fn_inputs
);

  string fail_tag;
  initial begin
    string test_name;
    string path;
    int unsigned dot;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unknown";
    path = $sformatf("%m");
    dot  = 0;
    while (dot < path.len() && path[dot] != ".") dot++;
    fail_tag = $sformatf("FAIL %s.%s: vc_pad_fn_checker %m", path.substr(0, dot - 1), test_name);
  end

  longint unsigned violations = 0;
  function automatic void violation(input string what);
    violations++;
    vc_pad_fn_count_pkg::violations++;
    if (PROBE) begin
      $display("CHECKER-PROBE %m caught at %0.3f ns: %s", $realtime, what);
    end else begin
      $display("%s %s at %0.3f ns", fail_tag, what, $realtime);
      $fatal(1);
    end
  endfunction

  // The time step of each input's last change; an input that moves and moves back within one
  // step counts as moved. Time 0 is the random initial state settling, not an event of the design.
  realtime         change_time          [INPUTS] = '{default: -1.0};
  realtime         reported_time = -1.0;
  longint unsigned input_events = 0;

  function automatic logic [INPUTS-1:0] moved_now();
    logic [INPUTS-1:0] moved;
    for (int index = 0; index < INPUTS; index++) moved[index] = (change_time[index] == $realtime);
    return moved;
  endfunction

  // Inputs moved in this step, the preset counted as described at PRESET_PAIR.
  function automatic int unsigned events_now();
    logic [INPUTS-1:0] moved;
    moved = moved_now();
    if (PRESET_PAIR && INPUTS >= 2 && moved[0]) begin
      if (fn_inputs[0] === 1'b1 && !moved[1]) moved[0] = 1'b0;
      if (fn_inputs[0] === 1'b0 && moved[1] && fn_inputs[1] === PRESET_VALUE) moved[0] = 1'b0;
    end
    return $countones(moved);
  endfunction

  for (genvar input_index = 0; input_index < INPUTS; input_index++) begin : g_input
    always @(fn_inputs[input_index]) begin
      if ($realtime > 0.0) begin
        change_time[input_index] = $realtime;
        input_events++;
        vc_pad_fn_count_pkg::input_events++;
        a_one_input_per_step :
        assert (events_now() <= 1 || reported_time == $realtime)
        else begin
          reported_time = $realtime;
          violation(
              $sformatf(
              "inputs {%s} = %b: %b moved in one time step", INPUT_NAMES, fn_inputs, moved_now()));
        end
      end
    end
  end

endmodule


// Prints the run totals, so that a run shows how many input changes the sequencing rule saw.
module vc_pad_fn_report;
  final begin
    $display("CHECKER vc_pad_fn_checker: %0d pad-side input changes checked, %0d violations",
             vc_pad_fn_count_pkg::input_events, vc_pad_fn_count_pkg::violations);
  end
endmodule

bind vc_bsr vc_pad_fn_report u_vc_pad_fn_report ();

// Pad function of an output cell: pad_out = MUX(mode, core_out, update).
bind vc_bc1_out vc_pad_fn_checker #(
    .INPUTS     (2),
    .INPUT_NAMES("mode,update")
) u_vc_pad_fn_checker (.fn_inputs({mode, update_q}));

// Core-input function of an input cell: core_in = MUX(mode_in, pad_in, update).
bind vc_bc1_in vc_pad_fn_checker #(
    .INPUTS     (2),
    .INPUT_NAMES("mode_in,update")
) u_vc_pad_fn_checker (.fn_inputs({mode_in, update_q}));

// Pad-enable function of a ControlR cell: MUX(mode, core_oe, update AND NOT highz), the update
// flop preset by the gated Reset*.
bind vc_bc_ctrlr vc_pad_fn_checker #(
    .INPUTS      (4),
    .INPUT_NAMES ("mode,highz,update,preset_n"),
    .PRESET_PAIR (1'b1),
    .PRESET_VALUE(PRESET_VALUE)
) u_vc_pad_fn_checker (.fn_inputs({mode, highz, update_q, preset_n}));

// Every pad-side mux cell: the select and the test-side data input (in0 is the system's).
bind vc_cell_mux2 vc_pad_fn_checker #(
    .INPUTS     (2),
    .INPUT_NAMES("sel,in1")
) u_vc_pad_fn_checker (.fn_inputs({sel, in1}));

// The HighZ gate of a ControlR cell.
bind vc_cell_and2b vc_pad_fn_checker #(
    .INPUTS     (2),
    .INPUT_NAMES("a,b_n")
) u_vc_pad_fn_checker (.fn_inputs({a, b_n}));
