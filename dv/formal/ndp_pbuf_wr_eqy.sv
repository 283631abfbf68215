// Frame writer seen as its neighbours see it, for the equivalence check.
module ndp_pbuf_wr_eqy
  import ndp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // BEATS
    input  logic              wr_valid,
    output logic              wr_ready,
    input  logic [DATA_W-1:0] wr_data,
    input  logic              wr_last,
    input  logic [       6:0] wr_bytes,

    // FRAME DONE, fields qualified
    output logic [CELL_W+LEN_W+FRAME_CELLS_W:0] done_report,

    // CELL SUPPLY
    input  logic              cell_valid,
    input  logic [CELL_W-1:0] new_cell,
    output logic              cell_take,

    // BANK WRITE
    output logic              bank_we,
    output logic [       1:0] bank_sel,
    output logic [CELL_W-1:0] bank_cell,
    output logic [DATA_W-1:0] bank_data,

    // METADATA WRITE, fields qualified
    output logic [2*CELL_W+FRAME_CELLS_W:0] meta_report
);

  logic                     meta_we;

  logic [       CELL_W-1:0] raw_meta_handle;
  logic [       CELL_W-1:0] raw_meta_last;
  logic [FRAME_CELLS_W-1:0] raw_meta_cells;

  ndp_pbuf_wr_if wr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign wr.valid = wr_valid;
  assign wr.data  = wr_data;
  assign wr.last  = wr_last;
  assign wr.bytes = wr_bytes;
  assign wr_ready = wr.ready;

  ndp_pbuf_wr u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr         (wr),
      .cell_valid (cell_valid),
      .new_cell   (new_cell),
      .cell_take  (cell_take),
      .bank_we    (bank_we),
      .bank_sel   (bank_sel),
      .bank_cell  (bank_cell),
      .bank_data  (bank_data),
      .meta_we    (meta_we),
      .meta_handle(raw_meta_handle),
      .meta_last  (raw_meta_last),
      .meta_cells (raw_meta_cells)
  );

  // QUALIFIED FIELDS
  // The frame report and the metadata write are read only in a cycle with
  // done (ndp_parse, and the metadata RAM by its write enable), so their
  // fields are compared in those cycles alone. Each strobe travels with its
  // fields, which keeps its register inside their partition.
  assign done_report = wr.done ? {1'b1, wr.done_handle, wr.done_len, wr.done_cells} : '0;
  assign meta_report = meta_we ? {1'b1, raw_meta_handle, raw_meta_last, raw_meta_cells} : '0;

endmodule
