// Packet table port: job fields and the next-packet link, by handle.
interface ndp_ptab_if (
  // Clock and reset serve the checkers bound where the interface is instantiated.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk,
  input logic rst_n
  /* verilator lint_on UNUSEDSIGNAL */
);
  import ndp_pkg::*;

  // WRITE
  logic                wr_valid;
  logic                wr_ready;
  logic [CELL_W-1:0]   wr_handle;
  logic                wr_job_en;
  job_t                wr_job;
  logic                wr_next_en;
  logic [CELL_W-1:0]   wr_next;

  // READ
  logic                rd_valid;
  logic                rd_ready;
  logic [CELL_W-1:0]   rd_handle;
  logic                rsp_valid;    // in request order, no backpressure
  job_t                rsp_job;
  logic [CELL_W-1:0]   rsp_next;

  modport src (output wr_valid, output wr_handle, output wr_job_en, output wr_job,
               output wr_next_en, output wr_next, input wr_ready,
               output rd_valid, output rd_handle, input rd_ready,
               input rsp_valid, input rsp_job, input rsp_next);
  modport dst (input wr_valid, input wr_handle, input wr_job_en, input wr_job,
               input wr_next_en, input wr_next, output wr_ready,
               input rd_valid, input rd_handle, output rd_ready,
               output rsp_valid, output rsp_job, output rsp_next);
  modport mon (input wr_valid, input wr_handle, input wr_job_en, input wr_job,
               input wr_next_en, input wr_next, input wr_ready,
               input rd_valid, input rd_handle, input rd_ready,
               input rsp_valid, input rsp_job, input rsp_next);
endinterface
