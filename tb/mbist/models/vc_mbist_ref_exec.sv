`timescale 1ns / 1ps
// Reference execution of a march: the access stream of the reference model applied, one clock
// tick per sys_clk edge, to a private SRAM model holding the same content and faults as the
// block's, giving the expected diagnosis (fail count, first fail, fail map, stop on first fail).
module vc_mbist_ref_exec
  import vc_mbist_ref_pkg::*;
#(
    parameter int unsigned WORDS = 1024,
    parameter int unsigned WIDTH = 32
);

  localparam int unsigned ADDR_W = $clog2(WORDS);
  // A stop-on-fail launches the accesses up to three edges after the failing read's launch.
  localparam int unsigned STOP_LATENCY = 3;

  logic [WIDTH-1:0] unused_dout;

  // The private memory is reached only through its functions; its ports stay idle.
  vc_sram_model #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_mem (
      .A_CLK      (1'b0),
      .A_MEN      (1'b0),
      .A_WEN      (1'b0),
      .A_REN      (1'b0),
      .A_ADDR     ({ADDR_W{1'b0}}),
      .A_DIN      ({WIDTH{1'b0}}),
      .A_DLY      (1'b1),
      .A_DOUT     (unused_dout),
      .A_BM       ({WIDTH{1'b0}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR({ADDR_W{1'b0}}),
      .A_BIST_DIN ({WIDTH{1'b0}}),
      .A_BIST_BM  ({WIDTH{1'b0}})
  );

  function automatic void execute(input setup_t setup, output diag_t diag);
    access_t         stream                   [$];
    longint unsigned now = 0;
    longint unsigned stop_cycle = 0;
    bit              stopping = 1'b0;
    word_t           full = width_mask(WIDTH);
    diag = '{default: 0};
    diag.first_fail_index = -1;
    access_stream(setup, WORDS, WIDTH, stream);
    foreach (stream[index]) begin
      if (stopping && stream[index].cycle > stop_cycle) break;
      while (now < stream[index].cycle) begin
        u_mem.clock_tick();
        now++;
      end
      diag.launched++;
      if (stream[index].write) begin
        u_mem.write_word(stream[index].addr, WIDTH'(stream[index].data),
                         WIDTH'(stream[index].mask));
      end else begin
        word_t read_value = word_t'(u_mem.read_word(stream[index].addr)) & full;
        word_t syndrome = read_value ^ stream[index].expected;
        if (syndrome != 0) begin
          if (diag.fail_count == 0) begin
            diag.first_fail_index = index;
            diag.ff_addr = stream[index].addr;
            diag.ff_element = stream[index].elem;
            diag.ff_op = stream[index].op;
            diag.ff_bg = stream[index].bg;
            diag.ff_mask_check = stream[index].mask_check;
            diag.ff_expected = stream[index].expected;
            diag.ff_read = read_value;
            if (setup.stop_on_fail) begin
              stopping   = 1'b1;
              stop_cycle = stream[index].cycle + STOP_LATENCY;
            end
          end
          if (diag.fail_count < FAIL_COUNT_MAX) diag.fail_count++;
          diag.fail_map |= syndrome;
        end
      end
    end
  endfunction

endmodule
