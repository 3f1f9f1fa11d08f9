// Single-port SRAM wrapper with the BIST port: the IHP SG13G2 macro of the requested size (A_DLY
// tied to 1 as its datasheet requires), or the project's behavioural model under VC_SRAM_MODEL.
module vc_sram_1p #(
    parameter int unsigned WORDS = 1024,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     men,
    input  logic                     wen,
    input  logic                     ren,
    input  logic [$clog2(WORDS)-1:0] addr,
    input  logic [        WIDTH-1:0] din,
    input  logic [        WIDTH-1:0] bm,
    output logic [        WIDTH-1:0] dout,
    input  logic                     bist_clk,
    input  logic                     bist_en,
    input  logic                     bist_men,
    input  logic                     bist_wen,
    input  logic                     bist_ren,
    input  logic [$clog2(WORDS)-1:0] bist_addr,
    input  logic [        WIDTH-1:0] bist_din,
    input  logic [        WIDTH-1:0] bist_bm
);

`ifdef VC_SRAM_MODEL
  vc_sram_model #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_model (
      .A_CLK      (clk),
      .A_MEN      (men),
      .A_WEN      (wen),
      .A_REN      (ren),
      .A_ADDR     (addr),
      .A_DIN      (din),
      .A_DLY      (1'b1),
      .A_DOUT     (dout),
      .A_BM       (bm),
      .A_BIST_CLK (bist_clk),
      .A_BIST_EN  (bist_en),
      .A_BIST_MEN (bist_men),
      .A_BIST_WEN (bist_wen),
      .A_BIST_REN (bist_ren),
      .A_BIST_ADDR(bist_addr),
      .A_BIST_DIN (bist_din),
      .A_BIST_BM  (bist_bm)
  );
`else
  // One arm per macro of the family: the pins are the same, only the name and widths differ.
  if (WORDS == 64 && WIDTH == 64) begin : g_64x64
    RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 256 && WIDTH == 8) begin : g_256x8
    RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 256 && WIDTH == 16) begin : g_256x16
    RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 256 && WIDTH == 32) begin : g_256x32
    RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 256 && WIDTH == 48) begin : g_256x48
    RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 256 && WIDTH == 64) begin : g_256x64
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 512 && WIDTH == 8) begin : g_512x8
    RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 512 && WIDTH == 16) begin : g_512x16
    RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 512 && WIDTH == 32) begin : g_512x32
    RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 512 && WIDTH == 64) begin : g_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 1024 && WIDTH == 8) begin : g_1024x8
    RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 1024 && WIDTH == 16) begin : g_1024x16
    RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 1024 && WIDTH == 32) begin : g_1024x32
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 1024 && WIDTH == 64) begin : g_1024x64
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 2048 && WIDTH == 64) begin : g_2048x64
    RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 4096 && WIDTH == 8) begin : g_4096x8
    RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else if (WORDS == 4096 && WIDTH == 16) begin : g_4096x16
    RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (addr),
        .A_DIN      (din),
        .A_DLY      (1'b1),
        .A_DOUT     (dout),
        .A_BM       (bm),
        .A_BIST_CLK (bist_clk),
        .A_BIST_EN  (bist_en),
        .A_BIST_MEN (bist_men),
        .A_BIST_WEN (bist_wen),
        .A_BIST_REN (bist_ren),
        .A_BIST_ADDR(bist_addr),
        .A_BIST_DIN (bist_din),
        .A_BIST_BM  (bist_bm)
    );
  end else begin : g_unsupported
    $error(
        "vc_sram_1p: IHP SG13G2 has no single-port macro with BIST port of %0d x %0d", WORDS, WIDTH
    );
  end
`endif

endmodule
