// Dispatcher to engine array: one command channel, one done channel and a
// release strobe per engine.
interface ndp_eng_if (
  // Clock and reset serve the checkers bound where the interface is instantiated.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk,
  input logic rst_n
  /* verilator lint_on UNUSEDSIGNAL */
);
  import ndp_pkg::*;

  // COMMANDS
  logic [ENGINES-1:0] cmd_valid;
  logic [ENGINES-1:0] cmd_ready;
  eng_cmd_t           cmd [ENGINES];

  // SCAN PART TO STORE, end of service
  logic [ENGINES-1:0] done_valid;
  logic [ENGINES-1:0] done_ready;   // asserted once the store is taken
  scan_dir_t          done_ctx [ENGINES];

  // ENGINE FREE, last verdict taken
  logic [ENGINES-1:0] release_dir;

  modport disp (output cmd_valid, output cmd, input cmd_ready,
                input done_valid, input done_ctx, output done_ready,
                input release_dir);
  modport scan (input cmd_valid, input cmd, output cmd_ready,
                output done_valid, output done_ctx, input done_ready,
                output release_dir);
  modport mon (input cmd_valid, input cmd, input cmd_ready,
               input done_valid, input done_ctx, input done_ready,
               input release_dir);
endinterface
