// Scan-context port of the record store: load and store one direction's
// scan part. A store taken by the port is seen by every later load of the
// same entry and by the entry's write-back.
interface ndp_sctx_if (
  // Clock and reset serve the checkers bound where the interface is instantiated.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk,
  input logic rst_n
  /* verilator lint_on UNUSEDSIGNAL */
);
  import ndp_pkg::*;

  // LOAD
  logic                ld_valid;
  logic                ld_ready;
  logic [ENTRY_W-1:0]  ld_entry;
  logic                ld_dir;
  logic                ld_rsp_valid;  // in request order, no backpressure
  scan_dir_t           ld_rsp_data;

  // STORE
  logic                st_valid;
  logic                st_ready;
  logic [ENTRY_W-1:0]  st_entry;
  logic                st_dir;
  scan_dir_t           st_data;

  modport src (output ld_valid, output ld_entry, output ld_dir, input ld_ready,
               input ld_rsp_valid, input ld_rsp_data,
               output st_valid, output st_entry, output st_dir, output st_data, input st_ready);
  modport dst (input ld_valid, input ld_entry, input ld_dir, output ld_ready,
               output ld_rsp_valid, output ld_rsp_data,
               input st_valid, input st_entry, input st_dir, input st_data, output st_ready);
  modport mon (input ld_valid, input ld_entry, input ld_dir, input ld_ready,
               input ld_rsp_valid, input ld_rsp_data,
               input st_valid, input st_entry, input st_dir, input st_data, input st_ready);
endinterface
