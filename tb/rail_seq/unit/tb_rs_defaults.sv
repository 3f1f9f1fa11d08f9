`timescale 1ns / 1ps
// vc_rail_seq at every default parameter (AUTO_START = 1, 1 ms slot delays, 20 ms timeouts,
// 5 us filters, 10 ms mute settle): an unconfigured board from POR to ON with the mute released,
// then a power-down, compared with the reference model at every edge.
module tb_rs_defaults;
  import vc_rs_ref_pkg::*;

  tb_rs_env #(
      .BENCH            ("tb_rs_defaults"),
      .AUTO_START       (1),
      .DELAY_RESET      (50_000),
      .TIMEOUT_RESET    (1_000_000),
      .FILTER_RESET     (250),
      .MUTE_LEAD_RESET  (25_000),
      .MUTE_SETTLE_RESET(500_000),
      .CONV_DELAY_RESET (50_000)
  ) env ();

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "unconfigured_on";
    case (name)
      "unconfigured_on": begin
        env.begin_test("unconfigured_on", 2_000_000);
        // Regulators a few hundred cycles slow, as real ones are.
        for (int r = 0; r < 6; r++) env.board.pg_delay[r] = 500 + 100 * r;
        env.wait_on_done(1_500_000);
        if (env.model.f.rail_en != 8'h3F) env.fail("not every rail enabled");
        env.wr(12'h004, 32'h12);
        env.wait_until_state(ST_OFF, 500_000);
        env.end_test(1'b1);
      end
      default: begin
        $display("FAIL tb_rs_defaults.%s: unknown test", name);
        $fatal(1);
      end
    endcase
  end
endmodule
