// Frame writer of the packet buffer: cell chaining, bank write stage and frame done.
module ndp_pbuf_wr
  import ndp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ndp_pbuf_wr_if.dst wr,

    // CELL SUPPLY
    input  logic              cell_valid,
    input  logic [CELL_W-1:0] new_cell,
    output logic              cell_take,

    // BANK WRITE
    output logic              bank_we,
    output logic [       1:0] bank_sel,
    output logic [CELL_W-1:0] bank_cell,
    output logic [DATA_W-1:0] bank_data,

    // PACKET TABLE WRITE
    output logic                     meta_we,
    output logic [       CELL_W-1:0] meta_handle,
    output logic [       CELL_W-1:0] meta_last,
    output logic [FRAME_CELLS_W-1:0] meta_cells
);

  localparam logic [LEN_W-1:0] BEAT_BYTES = LEN_W'(KEEP_W);

  logic                     first;  // next beat starts a frame
  logic [              1:0] beat;  // beat position within the cell
  logic [       CELL_W-1:0] cur_cell;
  logic [       CELL_W-1:0] handle;
  logic [FRAME_CELLS_W-1:0] cells;
  logic [        LEN_W-1:0] len;  // bytes of the beats taken so far

  logic                     port_open;  // low from the first edge of reset
  logic                     need_cell;
  logic                     take;
  logic [       CELL_W-1:0] beat_cell;
  logic [       CELL_W-1:0] frame_handle;
  logic [FRAME_CELLS_W-1:0] frame_cells;
  logic [        LEN_W-1:0] frame_len;

  // HANDSHAKE
  // Beat 0 of every cell needs a fresh cell, and only then can the port stall.
  assign need_cell    = (beat == 2'd0);
  assign wr.ready     = port_open && (!need_cell || cell_valid);
  assign take         = wr.valid && wr.ready;
  assign cell_take    = take && need_cell;

  assign beat_cell    = need_cell ? new_cell : cur_cell;
  assign frame_handle = first ? new_cell : handle;
  assign frame_cells  = first ? FRAME_CELLS_W'(1) : (need_cell ? cells + FRAME_CELLS_W'(1) : cells);
  assign frame_len    = first ? '0 : len;

  // A register in place of rst_n keeps the reset input off the ready path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_open <= 1'b0;
    end else begin
      port_open <= 1'b1;
    end
  end

  // FRAME STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first    <= 1'b1;
      beat     <= '0;
      cur_cell <= '0;
      handle   <= '0;
      cells    <= '0;
      len      <= '0;
    end else if (take) begin
      first    <= wr.last;
      beat     <= wr.last ? 2'd0 : beat + 2'd1;
      cur_cell <= beat_cell;
      handle   <= frame_handle;
      cells    <= frame_cells;
      len      <= frame_len + BEAT_BYTES;
    end
  end

  // BANK WRITE STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_we   <= 1'b0;
      bank_sel  <= '0;
      bank_cell <= '0;
    end else begin
      bank_we <= take;
      if (take) begin
        bank_sel  <= beat;
        bank_cell <= beat_cell;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      bank_data <= wr.data;
    end
  end

  // FRAME DONE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.done        <= 1'b0;
      wr.done_handle <= '0;
      wr.done_len    <= '0;
      wr.done_cells  <= '0;
      meta_last      <= '0;
    end else begin
      wr.done <= take && wr.last;
      if (take && wr.last) begin
        wr.done_handle <= frame_handle;
        wr.done_len    <= frame_len + LEN_W'(wr.bytes);
        wr.done_cells  <= frame_cells;
        meta_last      <= beat_cell;
      end
    end
  end

  assign meta_we     = wr.done;
  assign meta_handle = wr.done_handle;
  assign meta_cells  = wr.done_cells;

endmodule
