`timescale 1ns / 1ps
// Behavioural board for N rails, counted in sys_clk cycles at falling edges: a regulator per rail
// (power-good a programmable delay after its enable, off with it, able to glitch, never come good
// or be lost later), a trip monitor (a rail dropping while its load is on), the amplifier mute
// glitch and pop log, and converter reset monitoring.
module vc_rs_board #(
    parameter int unsigned N_RAILS = 6,
    parameter int unsigned N_CONV = 2,
    parameter int unsigned GLITCH_CYCLES = 4  // a mute level held shorter than this is a glitch
) (
    input  logic               clk,
    input  logic [N_RAILS-1:0] rail_en,
    input  logic               amp_mute,
    input  logic [ N_CONV-1:0] conv_rst_n,
    input  logic [N_RAILS-1:0] requested,
    input  logic [N_RAILS-1:0] conv_map  [N_CONV],
    output logic [N_RAILS-1:0] rail_pgood
);
  // ---------------------------------------------------------------------------------------------
  // API
  //   pg_delay[r]          cycles from enable to power-good (default 3)
  //   never_good[r]        1: the regulator never reports good
  //   lose_after[r]        >0: power-good is lost that many cycles after it first rose
  //   lose_now(r)          the regulator falls out of regulation until its enable falls
  //   glitch(r, at, width) power-good line low for width cycles, at cycles from now (the
  //                        regulator stays in regulation: a glitch of the line only)
  //   active               1: log from now on (set after POR; before it the outputs are random)
  //   clear_counts()       zero every counter
  //   counters             rail_drops  trips  mute_glitches  pops  conv_bad_releases
  //                        conv_changes  mute_changes  en_changes
  //   in_regulation[r]     the regulator's real state
  // ---------------------------------------------------------------------------------------------
  int unsigned pg_delay[N_RAILS];
  bit never_good[N_RAILS];
  int unsigned lose_after[N_RAILS];
  int unsigned glitch_at[N_RAILS];
  int unsigned glitch_len[N_RAILS];
  int unsigned on_count[N_RAILS];
  int unsigned good_count[N_RAILS];
  bit in_regulation[N_RAILS];
  bit lost[N_RAILS];
  int unsigned rail_drops = 0;
  int unsigned trips = 0;
  int unsigned mute_glitches = 0;
  int unsigned pops = 0;
  int unsigned conv_bad_releases = 0;
  int unsigned conv_changes = 0;
  int unsigned mute_changes = 0;
  int unsigned en_changes = 0;
  int unsigned mute_level_age = 0;
  logic mute_prev = 1'b1;
  logic [N_RAILS-1:0] en_prev = '0;
  logic [N_CONV-1:0] conv_prev = '0;
  bit quiet = 1'b0;
  bit active = 1'b0;  // logging starts when the test arms it, after POR

  initial begin
    for (int r = 0; r < N_RAILS; r++) begin
      pg_delay[r] = 3;
      never_good[r] = 1'b0;
      lose_after[r] = 0;
      glitch_at[r] = 0;
      glitch_len[r] = 0;
      on_count[r] = 0;
      good_count[r] = 0;
      in_regulation[r] = 1'b0;
      lost[r] = 1'b0;
    end
    rail_pgood = '0;
  end

  task automatic glitch(input int unsigned rail, input int unsigned at, input int unsigned width);
    glitch_at[rail]  = at + 1;
    glitch_len[rail] = width;
  endtask

  // The regulator falls out of regulation now and stays out until its enable falls.
  task automatic lose_now(input int unsigned rail);
    lost[rail] = 1'b1;
    in_regulation[rail] = 1'b0;
  endtask

  task automatic clear_counts();
    rail_drops = 0;
    trips = 0;
    mute_glitches = 0;
    pops = 0;
    conv_bad_releases = 0;
    conv_changes = 0;
    mute_changes = 0;
    en_changes = 0;
  endtask

  function automatic bit load_on(input int unsigned rail);
    if (!amp_mute) return 1'b1;
    for (int c = 0; c < N_CONV; c++) if (conv_rst_n[c] && conv_map[c][rail]) return 1'b1;
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    logic [N_RAILS-1:0] next_pgood;
    next_pgood = rail_pgood;
    if (!active) begin
      mute_prev = amp_mute;
      en_prev = rail_en;
      conv_prev = conv_rst_n;
      mute_level_age = 32'hFFFF;
    end
    for (int r = 0; r < N_RAILS; r++) begin
      // A rail dropping while its load (unmuted amplifier, converter out of reset) is on trips
      // the supervisor; the enable is sampled after the edge that changed it.
      if (active && en_prev[r] && !rail_en[r]) begin
        rail_drops++;
        if (load_on(r) || (mute_prev == 1'b0)) begin
          trips++;
          if (!quiet) $display("BOARD %0t: trip, rail %0d dropped with its load on", $time, r);
        end
      end
      if (rail_en[r]) begin
        on_count[r]++;
        if (!never_good[r] && !lost[r] && on_count[r] > pg_delay[r]) in_regulation[r] = 1'b1;
      end else begin
        on_count[r] = 0;
        in_regulation[r] = 1'b0;
        lost[r] = 1'b0;
        good_count[r] = 0;
      end
      if (in_regulation[r]) begin
        good_count[r]++;
        if (lose_after[r] != 0 && good_count[r] > lose_after[r]) begin
          in_regulation[r] = 1'b0;
          lost[r] = 1'b1;
          if (active && rail_en[r] && load_on(r)) begin
            trips++;
            if (!quiet) $display("BOARD %0t: trip, rail %0d lost with its load on", $time, r);
          end
        end
      end
      next_pgood[r] = in_regulation[r];
      if (glitch_at[r] > 0) begin
        glitch_at[r]--;
      end
      if (glitch_at[r] == 0 && glitch_len[r] > 0) begin
        next_pgood[r] = 1'b0;
        glitch_len[r]--;
      end
    end
    rail_pgood <= next_pgood;
    // Mute: a level that lasts fewer than GLITCH_CYCLES is a glitch; a release while a requested
    // rail is out of regulation is a pop.
    if (active && amp_mute !== mute_prev) begin
      mute_changes++;
      if (mute_level_age < GLITCH_CYCLES) begin
        mute_glitches++;
        if (!quiet)
          $display(
              "BOARD %0t: mute glitch, level %0b held %0d cycles", $time, mute_prev, mute_level_age
          );
      end
      if (amp_mute == 1'b0) begin
        for (int r = 0; r < N_RAILS; r++) begin
          if (requested[r] && !in_regulation[r]) begin
            pops++;
            if (!quiet) $display("BOARD %0t: pop, mute released with rail %0d not good", $time, r);
            break;
          end
        end
      end
      mute_level_age = 0;
    end else if (mute_level_age < 32'hFFFF_FFFF) begin
      mute_level_age++;
    end
    for (int c = 0; c < N_CONV; c++) begin
      if (active && conv_rst_n[c] !== conv_prev[c]) begin
        conv_changes++;
        if (conv_rst_n[c]) begin
          for (int r = 0; r < N_RAILS; r++) begin
            if (conv_map[c][r] && !in_regulation[r]) begin
              conv_bad_releases++;
              if (!quiet)
                $display("BOARD %0t: converter %0d released, rail %0d not good", $time, c, r);
              break;
            end
          end
        end
      end
    end
    if (active && rail_en !== en_prev) en_changes++;
    mute_prev = amp_mute;
    en_prev   = rail_en;
    conv_prev = conv_rst_n;
  end
endmodule
