// One copy of the transition, accept and match-list tables for an engine pair.
module ndp_scan_table
  import ndp_pkg::*;
#(
    parameter int ROW_ADDR_W    = STATE_W,
    parameter int ACCEPT_ROWS   = IMG_ACCEPT_BEATS,
    parameter int ACCEPT_ADDR_W = $clog2(IMG_ACCEPT_BEATS),
    parameter int MLIST_ROWS    = IMG_MLIST_BEATS,
    parameter int MLIST_ADDR_W  = $clog2(IMG_MLIST_BEATS)
) (
    input logic clk,

    // LOADER WRITES
    input logic              row_we,
    input logic              accept_we,
    input logic              mlist_we,
    input logic [      11:0] wr_index,
    input logic [DATA_W-1:0] wr_data,

    // TRANSITION ROWS
    input  logic [           1:0] row_re,
    input  logic [ROW_ADDR_W-1:0] row_addr [2],
    output logic [    DATA_W-1:0] row_rdata[2],

    // ACCEPT TABLE
    input  logic [              1:0] accept_re,
    input  logic [ACCEPT_ADDR_W-1:0] accept_addr [2],
    output logic [       DATA_W-1:0] accept_rdata[2],

    // MATCH LIST
    input  logic [             1:0] mlist_re,
    input  logic [MLIST_ADDR_W-1:0] mlist_addr [2],
    output logic [      DATA_W-1:0] mlist_rdata[2]
);

  // TRANSITION ROWS
  ndp_ram_dp #(
      .WIDTH (DATA_W),
      .DEPTH (STATES),
      .ADDR_W(ROW_ADDR_W)
  ) u_rows (
      .clk    (clk),
      .we     (row_we),
      .waddr  (wr_index[ROW_ADDR_W-1:0]),
      .wdata  (wr_data),
      .a_re   (row_re[0]),
      .a_addr (row_addr[0]),
      .a_rdata(row_rdata[0]),
      .b_re   (row_re[1]),
      .b_addr (row_addr[1]),
      .b_rdata(row_rdata[1])
  );

  // ACCEPT TABLE
  ndp_ram_dp #(
      .WIDTH (DATA_W),
      .DEPTH (ACCEPT_ROWS),
      .ADDR_W(ACCEPT_ADDR_W)
  ) u_accept (
      .clk    (clk),
      .we     (accept_we),
      .waddr  (wr_index[ACCEPT_ADDR_W-1:0]),
      .wdata  (wr_data),
      .a_re   (accept_re[0]),
      .a_addr (accept_addr[0]),
      .a_rdata(accept_rdata[0]),
      .b_re   (accept_re[1]),
      .b_addr (accept_addr[1]),
      .b_rdata(accept_rdata[1])
  );

  // MATCH LIST
  ndp_ram_dp #(
      .WIDTH (DATA_W),
      .DEPTH (MLIST_ROWS),
      .ADDR_W(MLIST_ADDR_W)
  ) u_mlist (
      .clk    (clk),
      .we     (mlist_we),
      .waddr  (wr_index[MLIST_ADDR_W-1:0]),
      .wdata  (wr_data),
      .a_re   (mlist_re[0]),
      .a_addr (mlist_addr[0]),
      .a_rdata(mlist_rdata[0]),
      .b_re   (mlist_re[1]),
      .b_addr (mlist_addr[1]),
      .b_rdata(mlist_rdata[1])
  );

endmodule
