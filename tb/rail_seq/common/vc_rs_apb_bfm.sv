`timescale 1ns / 1ps
// APB3 master bus-functional model: drives the bus at falling sys_clk edges, one transfer at a
// time (setup phase, then access phase), and returns PRDATA and PSLVERR as sampled just before
// the access-phase rising edge.
interface vc_rs_apb_bfm (
    input logic clk
);
  logic               psel = 1'b0;
  logic               penable = 1'b0;
  logic               pwrite = 1'b0;
  logic        [11:0] paddr = '0;
  logic        [31:0] pwdata = '0;
  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;
  int unsigned        transfers = 0;
  int unsigned        errors_seen = 0;
  int unsigned        not_ready = 0;
  // Values just before the rising edge, so that the access edge's own update is not seen.
  logic        [31:0] prdata_at_edge;
  logic               pslverr_at_edge;
  logic               pready_at_edge;

  task automatic transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    #1;
    // The access-phase values are the ones the slave presented before this edge.
    rdata = prdata_at_edge;
    error = pslverr_at_edge;
    if (pready_at_edge !== 1'b1) not_ready++;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    transfers++;
    if (error) errors_seen++;
  endtask

  always @(posedge clk) begin
    prdata_at_edge  <= prdata;
    pslverr_at_edge <= pslverr;
    pready_at_edge  <= pready;
  end

  task automatic write(input logic [11:0] addr, input logic [31:0] wdata, output logic error);
    logic [31:0] unused;
    transfer(1'b1, addr, wdata, unused, error);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] rdata, output logic error);
    transfer(1'b0, addr, 32'h0, rdata, error);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask
endinterface
