// Frame write port of the packet buffer.
interface ndp_pbuf_wr_if (
  // Clock and reset serve the checkers bound where the interface is instantiated.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk,
  input logic rst_n
  /* verilator lint_on UNUSEDSIGNAL */
);
  import ndp_pkg::*;

  // BEATS
  logic                valid;
  logic                ready;
  logic [DATA_W-1:0]   data;
  logic                last;
  logic [6:0]          bytes;        // valid bytes of the last beat, 1..64

  // FRAME DONE (one cycle after the last beat is taken)
  logic                done;
  logic [CELL_W-1:0]   done_handle;
  logic [LEN_W-1:0]    done_len;
  logic [FRAME_CELLS_W-1:0] done_cells;

  modport src (output valid, output data, output last, output bytes, input ready,
               input done, input done_handle, input done_len, input done_cells);
  modport dst (input valid, input data, input last, input bytes, output ready,
               output done, output done_handle, output done_len, output done_cells);
  modport mon (input valid, input data, input last, input bytes, input ready,
               input done, input done_handle, input done_len, input done_cells);
endinterface
