`timescale 1ns / 1ps
// vc_rail_seq at the narrowest legal set: one rail, one converter, a log of one entry.
module tb_rs_p1;
  tb_rs_env #(
      .BENCH     ("tb_rs_p1"),
      .N_RAILS   (1),
      .N_CONV    (1),
      .LOG_DEPTH (1),
      .AUTO_START(0)
  ) env ();

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "random";
    case (name)
      "random": env.t_random();
      "random_slots": env.t_random_slots();
      "apb_random": env.t_apb_random();
      default: begin
        $display("FAIL tb_rs_p1.%s: unknown test", name);
        $fatal(1);
      end
    endcase
  end
endmodule
