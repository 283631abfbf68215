// Single-port RAM built from a grid of the platform's single-port macros.
module ndp_ram_sp_macro #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // MACRO CHOICE
  localparam int KINDS = 6;

  function automatic int kind_depth(int kind);
    case (kind)
      0: return 256;
      1: return 2048;
      2: return 128;
      3: return 256;
      4: return 32;
      default: return 512;
    endcase
  endfunction

  function automatic int kind_width(int kind);
    case (kind)
      0: return 256;
      1: return 39;
      2: return 64;
      3: return 32;
      4: return 46;
      default: return 8;
    endcase
  endfunction

  // Footprint in 0.01 um2, with the 2 um placement halo on every side.
  function automatic int kind_cost(int kind);
    case (kind)
      0: return 327800;
      1: return 415070;
      2: return 53043;
      3: return 56856;
      4: return 15322;
      default: return 37628;
    endcase
  endfunction

  function automatic int tile_count(int kind);
    return ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
        ((WIDTH + kind_width(kind) - 1) / kind_width(kind));
  endfunction

  function automatic int best_kind();
    int best = 0;
    for (int kind = 1; kind < KINDS; kind++) begin
      if (tile_count(kind) * kind_cost(kind) < tile_count(best) * kind_cost(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int KIND = best_kind();
  localparam int MACRO_DEPTH = kind_depth(KIND);
  localparam int MACRO_WIDTH = kind_width(KIND);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ADDRESS SPLIT
  logic [    MACRO_ADDR_W-1:0] tile_addr;
  logic [           ROW_W-1:0] row_sel;
  logic [COLS*MACRO_WIDTH-1:0] wdata_pad;
  logic [COLS*MACRO_WIDTH-1:0] tile_rdata[ROWS];

  if (ADDR_W > MACRO_ADDR_W) begin : g_split
    assign tile_addr = addr[MACRO_ADDR_W-1:0];
    assign row_sel   = ROW_W'(addr[ADDR_W-1:MACRO_ADDR_W]);
  end else begin : g_narrow
    assign tile_addr = MACRO_ADDR_W'(addr);
    assign row_sel   = '0;
  end

  assign wdata_pad = (COLS * MACRO_WIDTH)'(wdata);

  // TILES
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic tile_ce;

    assign tile_ce = en && (row_sel == ROW_W'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic [MACRO_WIDTH-1:0] tile_wdata;
      logic [MACRO_WIDTH-1:0] tile_out;

      assign tile_wdata = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
      assign tile_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_out;

      if (KIND == 0) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_out)
        );
      end else if (KIND == 1) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_out)
        );
      end else if (KIND == 2) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_out)
        );
      end else if (KIND == 3) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_out)
        );
      end else if (KIND == 4) begin : g_32x46
        fakeram_32x46 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_out)
        );
      end else begin : g_512x8
        fakeram_512x8 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_out)
        );
      end
    end
  end

  // READ SELECT
  // The row of the last read is kept one-hot, one copy for each 64 bits of
  // the word, so the select that follows the macros needs no decode and each
  // copy drives a small load. It sits in the DFA table loop.
  if (ROWS > 1) begin : g_rows
    localparam int SLICE_BITS = 64;
    localparam int SLICES = (COLS * MACRO_WIDTH + SLICE_BITS - 1) / SLICE_BITS;
    localparam int PAD_W = SLICES * SLICE_BITS;

    logic [SLICES-1:0][ROWS-1:0] row_hot_q;
    logic [ PAD_W-1:0]           tile_wide [ROWS];
    /* verilator lint_off UNUSEDSIGNAL */  // pad bits of the last slice
    logic [ PAD_W-1:0]           rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk) begin
      if (en && !we) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          row_hot_q[slice] <= ROWS'(1) << row_sel;
        end
      end
    end

    always_comb begin
      rdata_pad = '0;
      for (int row = 0; row < ROWS; row++) begin
        tile_wide[row] = PAD_W'(tile_rdata[row]);
        for (int slice = 0; slice < SLICES; slice++) begin
          rdata_pad[slice*SLICE_BITS+:SLICE_BITS] |=
              tile_wide[row][slice*SLICE_BITS+:SLICE_BITS] & {SLICE_BITS{row_hot_q[slice][row]}};
        end
      end
    end

    assign rdata = rdata_pad[WIDTH-1:0];
  end else begin : g_one_row
    assign rdata = tile_rdata[0][WIDTH-1:0];
  end

endmodule
