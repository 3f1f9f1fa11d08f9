// RUNBIST (TCK): arms when RUNBIST becomes current, starts at the first Run-Test/Idle edge,
// aborts on an instruction change or Test-Logic-Reset, and keeps the 64-bit result register and
// the setup hold register that the sys_clk side snapshots at the start's acceptance.
module vc_mbist_runbist
  import vc_mbist_pkg::*;
(
    input  logic               tck,
    input  logic               tck_rst_n,
    input  logic               por_n,
    input  logic               select,
    input  logic               capture_dr,
    input  logic               shift_dr,
    input  logic               run_test_idle,
    input  logic               test_logic_reset,
    input  logic               tdi,
    output logic               tdo,
    input  setup_t             setup,
    output setup_t             setup_hold_q,
    input  status_t            status_tck,
           vc_mbist_req_if.tck req
);

  typedef enum logic [1:0] {
    RB_IDLE    = 2'd0,
    RB_ARMED   = 2'd1,
    RB_RUNNING = 2'd2
  } rb_state_e;

  rb_state_e                state;
  logic                     sel_q;
  logic                     start_req;
  logic                     abort_req;
  logic                     start_ack_tck;
  logic                     abort_ack_tck;
  logic                     crossing_free;
  logic                     arm;
  logic                     start_now;
  logic                     abort_cond;
  logic                     status_this;
  logic                     status_mine;
  logic                     status_lost;
  logic                     abort_now;
  status_t                  result_q;
  logic      [STATUS_W-1:0] shift_q;

  // ------------------------------------------------------------------
  // Acknowledges into TCK: reset by POR only, like the requests they answer.
  // ------------------------------------------------------------------
  vc_sync_2ff_arst #(
      .RESET_VALUE(1'b0)
  ) u_start_ack_sync (
      .clk   (tck),
      .arst_n(por_n),
      .d     (req.start_ack),
      .q     (start_ack_tck)
  );

  vc_sync_2ff_arst #(
      .RESET_VALUE(1'b0)
  ) u_abort_ack_sync (
      .clk   (tck),
      .arst_n(por_n),
      .d     (req.abort_ack),
      .q     (abort_ack_tck)
  );

  // The status copy carries the sys_clk side's start acknowledge as TAG, and the status
  // synchronizer delivers words in order. A start waits until the copy shows the previous
  // start's acknowledge, so every later copy with the new start's TAG was made after this start
  // was accepted: an older run's word can never be taken for this one.
  assign status_this = (status_tck.tag == start_req);
  assign crossing_free = (start_req == start_ack_tck) && status_this
                      && (abort_req == abort_ack_tck);
  assign arm = select && !sel_q;
  assign start_now = (state == RB_ARMED) && select && run_test_idle && crossing_free;
  assign abort_cond = !select || test_logic_reset;
  // The status answers this start: a TAP run, with this start's tag, ended.
  assign status_mine = status_this && status_tck.source && status_tck.done;
  // A core run keeps TAG, so a core run's word with this start's TAG means this run has ended
  // and a core run followed before its final word crossed: the result is lost, never passed.
  assign status_lost = status_this && !status_tck.source;
  assign abort_now = (state == RB_RUNNING) && !status_mine && !status_lost && abort_cond;

  // Requests: power-on reset only, so that a TRST* can neither fake nor cancel a toggle the
  // sys_clk side may already have seen; a TRST* reaches that side through its catcher.
  always_ff @(posedge tck or negedge por_n) begin
    if (!por_n) begin
      start_req <= 1'b0;
      abort_req <= 1'b0;
    end else begin
      if (start_now) begin
        start_req <= !start_req;
      end
      if (abort_now) begin
        abort_req <= !abort_req;
      end
    end
  end

  assign req.start_req = start_req;
  assign req.abort_req = abort_req;

  // ------------------------------------------------------------------
  // FSM and result register: TRST* and POR abort with TCK stopped.
  // ------------------------------------------------------------------
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      state    <= RB_IDLE;
      sel_q    <= 1'b0;
      result_q <= STATUS_AFTER_RESET;
    end else begin
      sel_q <= select;
      if (arm) begin
        state <= RB_ARMED;
      end else begin
        unique case (state)
          RB_ARMED: begin
            if (abort_cond) begin
              state <= RB_IDLE;
            end else if (start_now) begin
              result_q           <= '0;
              result_q.running   <= 1'b1;
              result_q.source    <= 1'b1;
              result_q.tag       <= !start_req;
              result_q.algorithm <= setup.algorithm;
              state              <= RB_RUNNING;
            end
          end
          RB_RUNNING: begin
            if (status_mine) begin
              result_q <= status_tck;
              state    <= RB_IDLE;
            end else if (status_lost || abort_cond) begin
              result_q.done    <= 1'b1;
              result_q.aborted <= 1'b1;
              result_q.running <= 1'b0;
              result_q.pass    <= 1'b0;
              state            <= RB_IDLE;
            end
          end
          default: state <= RB_IDLE;
        endcase
      end
    end
  end

  // ------------------------------------------------------------------
  // Setup hold register: loaded at the start edge, with the request toggle, and kept until the
  // next start, which waits for this one's acknowledge. The sys_clk side snapshots it only at
  // the acceptance of the start that loaded it, so it is stable whatever MBIST_SETUP does and
  // whatever the clock ratio. Datapath, no reset: read only after a start has loaded it.
  // ------------------------------------------------------------------
  always_ff @(posedge tck) begin
    if (start_now) begin
      setup_hold_q <= setup;
    end
  end

  // ------------------------------------------------------------------
  // Shift stage: datapath, no reset; bit 0 goes out first.
  // ------------------------------------------------------------------
  always_ff @(posedge tck) begin
    if (select && capture_dr) begin
      shift_q <= result_q;
    end else if (select && shift_dr) begin
      shift_q <= {tdi, shift_q[STATUS_W-1:1]};
    end
  end

  assign tdo = shift_q[0];

endmodule
