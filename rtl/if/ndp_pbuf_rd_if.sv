// Beat read port of the packet buffer. Responses return in request order
// and carry the request's tag and the cell's link.
interface ndp_pbuf_rd_if #(
  parameter int TAG_W = 1
) (
  // Clock and reset serve the checkers bound where the interface is instantiated.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk,
  input logic rst_n
  /* verilator lint_on UNUSEDSIGNAL */
);
  import ndp_pkg::*;

  // REQUEST
  logic                req_valid;
  logic                req_ready;
  logic [CELL_W-1:0]   req_cell;
  logic [1:0]          req_beat;
  logic [TAG_W-1:0]    req_tag;

  // RESPONSE (no backpressure)
  logic                rsp_valid;
  logic [DATA_W-1:0]   rsp_data;
  logic [CELL_W-1:0]   rsp_next;     // next cell of the chain
  logic [TAG_W-1:0]    rsp_tag;

  modport src (output req_valid, output req_cell, output req_beat, output req_tag, input req_ready,
               input rsp_valid, input rsp_data, input rsp_next, input rsp_tag);
  modport dst (input req_valid, input req_cell, input req_beat, input req_tag, output req_ready,
               output rsp_valid, output rsp_data, output rsp_next, output rsp_tag);
  modport mon (input req_valid, input req_cell, input req_beat, input req_tag, input req_ready,
               input rsp_valid, input rsp_data, input rsp_next, input rsp_tag);
endinterface
