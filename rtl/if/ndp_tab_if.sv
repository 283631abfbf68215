// Image loader to engine array: table writes and the scan pause.
interface ndp_tab_if (
  // Clock and reset serve the checkers bound where the interface is instantiated.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk,
  input logic rst_n
  /* verilator lint_on UNUSEDSIGNAL */
);
  import ndp_pkg::*;

  logic              wr_valid;
  tab_sel_e          wr_sel;
  logic [11:0]       wr_index;     // beat index within the table
  logic [DATA_W-1:0] wr_data;

  logic              pause_req;
  logic              paused;       // every engine stopped at a byte boundary
  logic              swap;         // while paused: the loaded small tables become active
  /* verilator lint_off UNUSEDSIGNAL */
  // The engines take both from the configuration; the checker compares them.
  logic [GEN_W-1:0]   generation;  // image the tables hold
  logic [STATE_W-1:0] start_state;
  /* verilator lint_on UNUSEDSIGNAL */

  modport loader (output wr_valid, output wr_sel, output wr_index, output wr_data,
                  output pause_req, output swap, output generation, output start_state,
                  input paused);
  modport scan (input wr_valid, input wr_sel, input wr_index, input wr_data,
                input pause_req, input swap, input generation, input start_state,
                output paused);
  modport mon (input wr_valid, input wr_sel, input wr_index, input wr_data,
               input pause_req, input swap, input generation, input start_state,
               input paused);
endinterface
