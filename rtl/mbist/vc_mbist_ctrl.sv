// Run controller (sys_clk): accepts TAP and core starts, snapshots and checks the setup, takes
// the SRAM with the datasheet's guard cycles around A_BIST_EN, ends runs and keeps the status.
module vc_mbist_ctrl
  import vc_mbist_pkg::*;
#(
    parameter int unsigned WIDTH  = WIDTH_DEFAULT,
    parameter int unsigned NUM_BG = num_bg_of(WIDTH)
) (
    input  logic                 sys_clk,
    input  logic                 sys_rst_n,
    input  logic                 tck_rst_n,
    input  logic                 core_start,
           vc_mbist_req_if.sys   req,
    input  setup_t               setup_hold,
           vc_mbist_run_if.ctrl  run,
           vc_mbist_mem_if.ctrl  mem,
           vc_mbist_fail_if.ctrl fail,
    output logic                 bist_active,
    output logic                 bist_done,
    output logic                 bist_pass,
    output status_t              status
);

  typedef enum logic [3:0] {
    CT_IDLE    = 4'd0,
    CT_CHECK   = 4'd1,
    CT_ACQUIRE = 4'd2,
    CT_QUIET   = 4'd3,
    CT_ENABLE  = 4'd4,
    CT_RUN     = 4'd5,
    CT_DRAIN   = 4'd6,
    CT_DISABLE = 4'd7,
    CT_RELEASE = 4'd8,
    CT_FINISH  = 4'd9
  } ctrl_state_e;

  localparam setup_t CORE_SETUP = default_setup(NUM_BG);

  ctrl_state_e               state;
  logic                      start_seen;
  logic                      abort_seen;
  logic                      tap_reset_caught_n;
  logic                      tap_reset_seen_n;
  logic                      tap_reset_sys;
  logic                      start_ack;
  logic                      abort_ack;
  logic                      core_start_q;
  logic                      core_rise;
  logic                      core_wait;
  logic                      core_pending_q;
  logic                      start_pending;
  logic                      abort_pending;
  logic                      tap_abort;
  logic                      start_void_q;
  logic                      start_void;
  logic                      accept_tap;
  logic                      accept_core;
  logic                      accept;
  logic                      abortable;
  logic                      abort_now;
  logic                      fail_stop;
  logic        [ERROR_W-1:0] setup_err;
  setup_t                    cfg_q;
  logic                      src_tap_q;
  logic                      running_q;
  logic                      done_q;
  logic                      pass_q;
  logic                      aborted_q;
  logic        [ERROR_W-1:0] error_q;

  // ------------------------------------------------------------------
  // Crossings into sys_clk
  // ------------------------------------------------------------------
  vc_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_start_sync (
      .clk  (sys_clk),
      .rst_n(sys_rst_n),
      .d    (req.start_req),
      .q    (start_seen)
  );

  vc_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_abort_sync (
      .clk  (sys_clk),
      .rst_n(sys_rst_n),
      .d    (req.abort_req),
      .q    (abort_seen)
  );

  // TAP-reset catcher: asserts asynchronously with TRST* or POR, so a pulse of any width is
  // caught even with sys_clk stopped, and holds for two sys_clk edges past the release; its
  // asynchronous fall is then synchronized like any level.
  vc_reset_sync u_tap_reset_catch (
      .clk   (sys_clk),
      .arst_n(tck_rst_n),
      .rst_n (tap_reset_caught_n)
  );

  vc_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_tap_reset_sync (
      .clk  (sys_clk),
      .rst_n(sys_rst_n),
      .d    (tap_reset_caught_n),
      .q    (tap_reset_seen_n)
  );

  assign tap_reset_sys = !tap_reset_seen_n;

  // ------------------------------------------------------------------
  // Start and abort decisions
  // ------------------------------------------------------------------
  assign start_pending = (start_seen != start_ack);
  assign abort_pending = (abort_seen != abort_ack);
  assign tap_abort = abort_pending || tap_reset_sys;
  // Every TAP start is accepted, and its run ends with a status word of its own TAG, so the TCK
  // side always gets an end for its start. A start that met an abort or a TAP reset while it
  // was pending (the abort toggle is seen for one cycle only, hence the flag) or meets one at
  // acceptance is accepted as aborted and never touches the SRAM.
  assign start_void = start_void_q || tap_abort;
  assign accept_tap = (state == CT_IDLE) && start_pending;
  // A core start is remembered until served; a TAP start waiting at the same time goes first.
  assign core_rise = core_start && !core_start_q;
  assign core_wait = core_rise || core_pending_q;
  assign accept_core = (state == CT_IDLE) && core_wait && !accept_tap;
  assign accept = accept_tap || accept_core;

  assign abortable = (state == CT_CHECK) || (state == CT_ACQUIRE) || (state == CT_QUIET)
                  || (state == CT_ENABLE) || (state == CT_RUN);
  assign abort_now = abortable && src_tap_q && tap_abort;
  assign fail_stop = (state == CT_RUN) && cfg_q.stop_on_fail && fail.fail;
  assign setup_err = setup_error(cfg_q, NUM_BG);

  assign run.stop = ((state == CT_ENABLE) || (state == CT_RUN)) && (abort_now || fail_stop);
  assign run.start = (state == CT_ENABLE) && !run.stop;
  assign run.cfg = cfg_q;
  assign fail.clear = accept;

  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      start_ack      <= 1'b0;
      abort_ack      <= 1'b0;
      start_void_q   <= 1'b0;
      core_start_q   <= 1'b0;
      core_pending_q <= 1'b0;
    end else begin
      core_start_q   <= core_start;
      core_pending_q <= core_wait && !accept_core;
      abort_ack      <= abort_seen;
      if (accept_tap) begin
        start_ack    <= start_seen;
        start_void_q <= 1'b0;
      end else if (start_pending && tap_abort) begin
        start_void_q <= 1'b1;
      end
    end
  end

  assign req.start_ack = start_ack;
  assign req.abort_ack = abort_ack;

  // ------------------------------------------------------------------
  // Run FSM (edge numbers from the acceptance edge, see the specification)
  // ------------------------------------------------------------------
  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      state       <= CT_IDLE;
      cfg_q       <= CORE_SETUP;
      src_tap_q   <= 1'b0;
      running_q   <= 1'b0;
      done_q      <= 1'b0;
      pass_q      <= 1'b0;
      aborted_q   <= 1'b0;
      error_q     <= ERR_NONE;
      bist_active <= 1'b0;
      bist_done   <= 1'b0;
      bist_pass   <= 1'b0;
    end else begin
      unique case (state)
        CT_IDLE: begin
          if (accept) begin
            // The TCK side's setup hold register is stable from the start until this start is
            // acknowledged, that is, until this edge.
            cfg_q     <= accept_tap ? setup_hold : CORE_SETUP;
            src_tap_q <= accept_tap;
            running_q <= 1'b1;
            done_q    <= 1'b0;
            pass_q    <= 1'b0;
            aborted_q <= accept_tap && start_void;
            error_q   <= ERR_NONE;
            bist_done <= 1'b0;
            bist_pass <= 1'b0;
            state     <= (accept_tap && start_void) ? CT_FINISH : CT_CHECK;
          end
        end
        CT_CHECK: begin
          if (abort_now) begin
            aborted_q <= 1'b1;
            state     <= CT_FINISH;
          end else if (setup_err != ERR_NONE) begin
            error_q <= setup_err;
            state   <= CT_FINISH;
          end else begin
            bist_active <= 1'b1;
            state       <= CT_ACQUIRE;
          end
        end
        CT_ACQUIRE, CT_QUIET, CT_ENABLE, CT_RUN: begin
          if (abort_now) begin
            aborted_q <= 1'b1;
            state     <= CT_DRAIN;
          end else if (fail_stop) begin
            state <= CT_DRAIN;
          end else begin
            unique case (state)
              CT_ACQUIRE: state <= CT_QUIET;
              CT_QUIET:   state <= CT_ENABLE;
              CT_ENABLE:  state <= CT_RUN;
              default: begin
                if (!run.busy) begin
                  state <= CT_DRAIN;
                end
              end
            endcase
          end
        end
        CT_DRAIN:   state <= CT_DISABLE;
        CT_DISABLE: begin
          bist_active <= 1'b0;
          state       <= CT_RELEASE;
        end
        CT_RELEASE: state <= CT_FINISH;
        CT_FINISH: begin
          // A core start waiting for this run keeps bist_done low until its own run ends.
          running_q <= 1'b0;
          done_q    <= 1'b1;
          pass_q    <= !aborted_q && (error_q == ERR_NONE) && !fail.any_fail;
          bist_done <= !core_wait;
          bist_pass <= !core_wait && !aborted_q && (error_q == ERR_NONE) && !fail.any_fail;
          state     <= CT_IDLE;
        end
        default:    state <= CT_IDLE;
      endcase
    end
  end

  // A_BIST_EN: rises entering CT_ENABLE, falls entering CT_DISABLE. Reset asynchronously, like
  // the BIST port enables in the sequencer: the macro must see neither an access nor an
  // A_BIST_EN change without its guard cycles from power-up, before the first sys_clk edge.
  always_ff @(posedge sys_clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      mem.bist_en <= 1'b0;
    end else if ((state == CT_QUIET) && !abort_now) begin
      mem.bist_en <= 1'b1;
    end else if (state == CT_DRAIN) begin
      mem.bist_en <= 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // Status word (the diagnosis record is cleared at acceptance, so it reads 0 without fails)
  // ------------------------------------------------------------------
  always_comb begin
    status               = '0;
    status.done          = done_q;
    status.pass          = pass_q;
    status.aborted       = aborted_q;
    status.running       = running_q;
    status.error         = error_q;
    status.fail_count    = fail.fail_count;
    status.ff_addr       = ADDR_FIELD_W'(fail.ff_addr);
    status.ff_elem       = fail.ff_elem;
    status.ff_op         = fail.ff_op;
    status.ff_bg         = fail.ff_bg;
    status.ff_mask_check = fail.ff_mask_phase;
    status.algorithm     = cfg_q.algorithm;
    status.source        = src_tap_q;
    status.tag           = start_ack;
  end

endmodule
