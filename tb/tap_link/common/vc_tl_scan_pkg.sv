// Scans of the linked chain through the project's JTAG BFM, each checked against the chain
// reference taken at the capture, plus the link-register and IDCODE-chain checks that the
// linking benches share. Expected values come from the reference and the TAP parameters.
package vc_tl_scan_pkg;
  import vc_pkg::*;
  import vc_tl_ref_tap_pkg::*;
  import vc_tl_ref_chain_pkg::*;

  localparam logic [15:0] PASS_PATTERN = 16'hC3A5;

  // ------------------------------------------------------------------
  // API
  //   new(bfm, chain, tag, op_tap_link, op_clamp_idcode)
  //   settle()                          let the reference take the falling edge a task ended on
  //   check_scan(what, got, want, len)  bit by bit, FAIL naming the first difference
  //   scan_ir(clamp_op, tap_ops, what, end_state)     whole-chain IR scan with a length check
  //   scan_dr(link_value, data, what, captured, end_state)   whole-chain DR scan
  //   load_clamp(op, what, end_state)   op into vestige_clamp, BYPASS into every linked TAP
  //   write_link(request, what, end_state), write_link_dr(...) (TAP_LINK already current)
  //   expect_link(linked, enabled, what)   link register read back, against the test's values
  //   idcode_chain(mask, length), expect_idcodes(mask, what)   IDCODEs of the TAPs in mask
  //   scans_checked, compare_dr (0: the DR scan's bits are not the reference's to predict)
  // ------------------------------------------------------------------
  class vc_tl_scanner;
    virtual vc_jtag_bfm bfm;
    vc_tl_ref_chain     chain;
    string              tag;
    tl_ir_t             op_tap_link;
    tl_ir_t             op_clamp_idcode;
    longint unsigned    scans_checked;

    function new(input virtual vc_jtag_bfm bfm_if, input vc_tl_ref_chain chain_model,
                 input string fail_tag, input tl_ir_t tap_link_opcode,
                 input tl_ir_t clamp_idcode_opcode);
      bfm = bfm_if;
      chain = chain_model;
      tag = fail_tag;
      op_tap_link = tap_link_opcode;
      op_clamp_idcode = clamp_idcode_opcode;
      scans_checked = 0;
    endfunction

    function void fail(input string reason);
      $display("FAIL %s: %s at %0t", tag, reason, $time);
      $fatal(1);
    endfunction

    function void check(input bit condition, input string reason);
      if (condition !== 1'b1) fail(reason);
    endfunction

    // A BFM task returns at a falling edge, before the reference has taken it.
    task settle();
      #1;
    endtask

    function tl_taps_t present_mask();
      return chain.present_mask();
    endfunction

    function void check_scan(input string what, input tl_scan_t got, input tl_scan_t want,
                             input int unsigned len);
      for (int unsigned bit_index = 0; bit_index < len; bit_index++) begin
        if (got[bit_index] !== want[bit_index])
          fail($sformatf(
               "%s: bit %0d of %0d is %b, expected %b (got %h, expected %h)",
               what,
               bit_index,
               len,
               got[bit_index],
               want[bit_index],
               got,
               want
               ));
      end
      scans_checked++;
    endfunction

    // Sixteen pattern bits go in first and come out after the capture bits, a check of the
    // chain's length; the instructions follow them and end in the IRs. The reference is read in
    // Capture-IR, where nothing it holds can change before the capture.
    task scan_ir(input tl_ir_t clamp_op, input tl_ir_t tap_ops[TL_MAX_TAPS], input string what,
                 input tap_state_e end_state = TAP_RUN_TEST_IDLE);
      tl_scan_t captured;
      tl_scan_t want;
      tl_scan_t value;
      int unsigned length;
      bfm.goto_state(TAP_CAPTURE_IR);
      settle();
      length = chain.ir_length();
      want   = chain.ir_capture_word() | (tl_scan_t'(PASS_PATTERN) << length);
      value  = (chain.ir_scan_word(clamp_op, tap_ops) << 16) | tl_scan_t'(PASS_PATTERN);
      bfm.shift_ir(value, length + 16, captured, end_state);
      check_scan({"IR scan ", what}, captured, want, length + 16);
    endtask

    // In Capture-DR the next rising edge captures; the enables settle before it.
    task scan_dr(input logic [TL_LINK_LEN-1:0] link_value, input tl_data_t data[TL_MAX_TAPS],
                 input string what, output tl_scan_t captured,
                 input tap_state_e end_state = TAP_RUN_TEST_IDLE);
      tl_scan_t want;
      tl_scan_t value;
      int unsigned length;
      bfm.goto_state(TAP_CAPTURE_DR);
      settle();
      length = chain.dr_length();
      want   = chain.dr_capture_word();
      value  = chain.dr_scan_word(link_value, data);
      bfm.shift_dr(value, length, captured, end_state);
      check_scan({"DR scan ", what}, captured, want, length);
    endtask

    function void all_ops(input tl_ir_t value, output tl_ir_t ops[TL_MAX_TAPS]);
      foreach (ops[index]) ops[index] = value;
    endfunction

    task load_clamp(input tl_ir_t clamp_op, input string what,
                    input tap_state_e end_state = TAP_RUN_TEST_IDLE);
      tl_ir_t ops[TL_MAX_TAPS];
      all_ops('1, ops);
      scan_ir(clamp_op, ops, what, end_state);
    endtask

    task write_link_dr(input tl_taps_t request_value, input string what,
                       input tap_state_e end_state = TAP_RUN_TEST_IDLE);
      tl_data_t data[TL_MAX_TAPS];
      tl_scan_t captured;
      foreach (data[index]) data[index] = '0;
      scan_dr({8'h00, request_value}, data, {what, ": link register"}, captured, end_state);
    endtask

    task write_link(input tl_taps_t request_value, input string what,
                    input tap_state_e end_state = TAP_RUN_TEST_IDLE);
      load_clamp(op_tap_link, {what, ": TAP_LINK"});
      write_link_dr(request_value, what, end_state);
    endtask

    // Reading writes too: the request now is written back, so that nothing changes. The linked
    // TAPs' BYPASS bits come out first, one per TAP the test expects linked.
    task expect_link(input tl_taps_t want_linked, input tl_taps_t want_enabled, input string what);
      tl_data_t data[TL_MAX_TAPS];
      tl_scan_t captured;
      tl_taps_t link_field;
      tl_taps_t enabled_field;
      foreach (data[index]) data[index] = '0;
      load_clamp(op_tap_link, {what, ": TAP_LINK"}, TAP_PAUSE_IR);
      scan_dr({8'h00, chain.request}, data, {what, ": link readback"}, captured);
      captured = captured >> $countones(want_linked & present_mask());
      link_field = captured[TL_MAX_TAPS-1:0];
      enabled_field = captured[TL_LINK_LEN-1:TL_MAX_TAPS];
      check(
          link_field === (want_linked & present_mask()) &&
            enabled_field === (want_enabled & present_mask()),
          $sformatf(
          "%s: link register reads LINK %b ENABLED %b, expected %b %b",
          what,
          link_field,
          enabled_field,
          want_linked & present_mask(),
          want_enabled & present_mask()
          ));
    endtask

    // IDCODE (or the BYPASS bit of a TAP without one) of every TAP in mask and of vestige_clamp,
    // from the TAP parameters; valid where each has IDCODE current (after a reset).
    function tl_scan_t idcode_chain(input tl_taps_t mask, output int unsigned length);
      tl_scan_t word;
      word   = '0;
      length = 0;
      for (int index = int'(chain.n_taps) - 1; index >= 0; index--) begin
        if (mask[index]) begin
          if (chain.taps[index].cfg.has_idcode) begin
            word |= tl_scan_t'(chain.taps[index].cfg.idcode) << length;
            length += 32;
          end else begin
            length += 1;
          end
        end
      end
      word |= tl_scan_t'(chain.clamp.cfg.idcode) << length;
      length += 32;
      return word;
    endfunction

    task expect_idcodes(input tl_taps_t mask, input string what);
      tl_data_t data[TL_MAX_TAPS];
      tl_scan_t captured;
      tl_scan_t want;
      int unsigned length;
      foreach (data[index]) data[index] = '0;
      want = idcode_chain(mask & present_mask(), length);
      scan_dr('0, data, {what, ": IDCODE chain"}, captured);
      check_scan({what, ": IDCODE chain from the parameters"}, captured, want, length);
    endtask

    // IDCODE into vestige_clamp and every linked TAP, then the chain's IDCODEs.
    task idcode_everywhere(input tl_taps_t mask, input string what);
      tl_ir_t ops[TL_MAX_TAPS];
      all_ops('1, ops);
      for (int index = 0; index < int'(chain.n_taps); index++)
        if (chain.taps[index].cfg.has_idcode) ops[index] = chain.taps[index].cfg.op_idcode;
      scan_ir(op_clamp_idcode, ops, {what, ": IDCODE everywhere"});
      expect_idcodes(mask, what);
    endtask
  endclass

endpackage
