// Simple dual-port RAM built from a grid of the platform's 1R1W register files.
module ndp_ram_1r1w_macro #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // MACRO CHOICE
  localparam int KINDS = 3;

  function automatic int kind_depth(int kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int kind_width(int kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  // Footprint in 0.01 um2, with the 2 um placement halo on every side.
  function automatic int kind_cost(int kind);
    case (kind)
      0: return 46474;
      1: return 39552;
      default: return 20966;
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
  logic [    MACRO_ADDR_W-1:0] tile_waddr;
  logic [    MACRO_ADDR_W-1:0] tile_raddr;
  logic [           ROW_W-1:0] wrow_sel;
  logic [           ROW_W-1:0] rrow_sel;
  logic [COLS*MACRO_WIDTH-1:0] wdata_pad;
  logic [COLS*MACRO_WIDTH-1:0] tile_rdata [ROWS];

  if (ADDR_W > MACRO_ADDR_W) begin : g_split
    assign tile_waddr = waddr[MACRO_ADDR_W-1:0];
    assign tile_raddr = raddr[MACRO_ADDR_W-1:0];
    assign wrow_sel   = ROW_W'(waddr[ADDR_W-1:MACRO_ADDR_W]);
    assign rrow_sel   = ROW_W'(raddr[ADDR_W-1:MACRO_ADDR_W]);
  end else begin : g_narrow
    assign tile_waddr = MACRO_ADDR_W'(waddr);
    assign tile_raddr = MACRO_ADDR_W'(raddr);
    assign wrow_sel   = '0;
    assign rrow_sel   = '0;
  end

  assign wdata_pad = (COLS * MACRO_WIDTH)'(wdata);

  // TILES
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic tile_wen;
    logic tile_ren;

    assign tile_wen = we && (wrow_sel == ROW_W'(row));
    assign tile_ren = re && (rrow_sel == ROW_W'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic [MACRO_WIDTH-1:0] tile_wdata;
      logic [MACRO_WIDTH-1:0] tile_out;

      assign tile_wdata = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
      assign tile_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_out;

      if (KIND == 0) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (tile_ren),
            .raddr_in (tile_raddr),
            .rdata_out(tile_out),
            .wen_in   (tile_wen),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wdata),
            .wmask_in ('1)
        );
      end else if (KIND == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (tile_ren),
            .raddr_in (tile_raddr),
            .rdata_out(tile_out),
            .wen_in   (tile_wen),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wdata),
            .wmask_in ('1)
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (tile_ren),
            .raddr_in (tile_raddr),
            .rdata_out(tile_out),
            .wen_in   (tile_wen),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wdata),
            .wmask_in ('1)
        );
      end
    end
  end

  // READ SELECT
  if (ROWS > 1) begin : g_rows
    logic [           ROW_W-1:0] rrow_sel_q;  // row of the last read
    /* verilator lint_off UNUSEDSIGNAL */  // pad bits of the last column
    logic [COLS*MACRO_WIDTH-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk) begin
      if (re) begin
        rrow_sel_q <= rrow_sel;
      end
    end

    always_comb begin
      rdata_pad = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (rrow_sel_q == ROW_W'(row)) begin
          rdata_pad = tile_rdata[row];
        end
      end
    end

    assign rdata = rdata_pad[WIDTH-1:0];
  end else begin : g_one_row
    assign rdata = tile_rdata[0][WIDTH-1:0];
  end

endmodule
