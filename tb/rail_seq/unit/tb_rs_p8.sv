`timescale 1ns / 1ps
// vc_rail_seq at the widest legal set (eight rails, four converters) with a log of three entries,
// no filter and no mute lead by reset: random runs and register traffic against the models.
module tb_rs_p8;
  tb_rs_env #(
      .BENCH          ("tb_rs_p8"),
      .N_RAILS        (8),
      .N_CONV         (4),
      .LOG_DEPTH      (3),
      .AUTO_START     (0),
      .FILTER_RESET   (0),
      .MUTE_LEAD_RESET(0)
  ) env ();

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "random";
    case (name)
      "random": env.t_random();
      "random_slots": env.t_random_slots();
      "apb_random": env.t_apb_random();
      default: begin
        $display("FAIL tb_rs_p8.%s: unknown test", name);
        $fatal(1);
      end
    endcase
  end
endmodule
