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
    input logic bank, // accept and match-list bank in use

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

  // ACCEPT TABLE AND MATCH LIST
  // Two banks each. The loader writes the bank not in use while the engines
  // read the other, so its writes never take a read port from them. The bank
  // only changes while no engine reads.
  logic [DATA_W-1:0] accept_bank_rdata[2][2];
  logic [DATA_W-1:0] mlist_bank_rdata [2][2];

  for (genvar copy_bank = 0; copy_bank < 2; copy_bank++) begin : g_bank
    logic in_use;

    assign in_use = (bank == 1'(copy_bank));

    ndp_ram_dp #(
        .WIDTH (DATA_W),
        .DEPTH (ACCEPT_ROWS),
        .ADDR_W(ACCEPT_ADDR_W)
    ) u_accept (
        .clk    (clk),
        .we     (accept_we && !in_use),
        .waddr  (wr_index[ACCEPT_ADDR_W-1:0]),
        .wdata  (wr_data),
        .a_re   (accept_re[0] && in_use),
        .a_addr (accept_addr[0]),
        .a_rdata(accept_bank_rdata[copy_bank][0]),
        .b_re   (accept_re[1] && in_use),
        .b_addr (accept_addr[1]),
        .b_rdata(accept_bank_rdata[copy_bank][1])
    );

    ndp_ram_dp #(
        .WIDTH (DATA_W),
        .DEPTH (MLIST_ROWS),
        .ADDR_W(MLIST_ADDR_W)
    ) u_mlist (
        .clk    (clk),
        .we     (mlist_we && !in_use),
        .waddr  (wr_index[MLIST_ADDR_W-1:0]),
        .wdata  (wr_data),
        .a_re   (mlist_re[0] && in_use),
        .a_addr (mlist_addr[0]),
        .a_rdata(mlist_bank_rdata[copy_bank][0]),
        .b_re   (mlist_re[1] && in_use),
        .b_addr (mlist_addr[1]),
        .b_rdata(mlist_bank_rdata[copy_bank][1])
    );
  end

  for (genvar port = 0; port < 2; port++) begin : g_port
    assign accept_rdata[port] = accept_bank_rdata[bank][port];
    assign mlist_rdata[port]  = mlist_bank_rdata[bank][port];
  end

endmodule
