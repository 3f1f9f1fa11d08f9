`timescale 1ns / 1ps
// Tests of vc_rail_seq with AUTO_START = 1: unconfigured power-up after POR (short reset values
// here; tb_rs_defaults runs the real ones), and the automatic START held at reset.
module tb_rs_auto;
  import vc_rs_ref_pkg::*;

  tb_rs_env #(
      .BENCH     ("tb_rs_auto"),
      .AUTO_START(1)
  ) env ();

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "auto_start";
    case (name)
      "auto_start": begin
        env.begin_test("auto_start", 20_000);
        env.wait_on_done(5000);
        if (env.model.f.rail_en != 8'h3F) env.fail("not every rail enabled after AUTO_START");
        env.end_test(1'b1);
      end
      "auto_start_held": begin
        // Held at the first edge after reset: the automatic START waits for the end of the hold.
        env.test_name = "auto_start_held";
        env.watchdog_edges = 20_000;
        env.sys_persist = 1'b1;
        env.por();
        env.cycles(50);
        if (env.model.f.state != ST_OFF) env.fail("left OFF while held");
        env.set_hold(1'b0);
        env.wait_on_done(5000);
        env.end_test(1'b1);
      end
      "auto_start_empty": begin
        // Nothing requested at reset: START goes to ON at once and runs the tail.
        env.test_name = "auto_start_empty";
        env.watchdog_edges = 20_000;
        env.rail_req = '0;
        env.por();
        env.wait_on_done(5000);
        @(negedge env.clk);
        env.rail_req = '1;
        env.wait_on_done(5000);
        env.end_test(1'b1);
      end
      default: begin
        $display("FAIL tb_rs_auto.%s: unknown test", name);
        $fatal(1);
      end
    endcase
  end
endmodule
