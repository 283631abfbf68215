// Two read ports over a pair of single-port arrays written together.
module ndp_ram_dp #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              a_re,
    input  logic [ADDR_W-1:0] a_addr,
    output logic [ WIDTH-1:0] a_rdata,
    input  logic              b_re,
    input  logic [ADDR_W-1:0] b_addr,
    output logic [ WIDTH-1:0] b_rdata
);

  // A write occupies both arrays, so a read in the same cycle is lost.
  ndp_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram_a (
      .clk  (clk),
      .en   (we | a_re),
      .we   (we),
      .addr (we ? waddr : a_addr),
      .wdata(wdata),
      .rdata(a_rdata)
  );

  ndp_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram_b (
      .clk  (clk),
      .en   (we | b_re),
      .we   (we),
      .addr (we ? waddr : b_addr),
      .wdata(wdata),
      .rdata(b_rdata)
  );

endmodule
