// AXI4-Stream channel.
interface ndp_axis_if #(
  parameter int DATA_W = 512,
  parameter int USER_W = 1,
  parameter int DEST_W = 1
) (
  // Clock and reset serve the checkers bound where the interface is instantiated.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk,
  input logic rst_n
  /* verilator lint_on UNUSEDSIGNAL */
);
  logic                tvalid;
  logic                tready;
  logic [DATA_W-1:0]   tdata;
  logic [DATA_W/8-1:0] tkeep;
  logic                tlast;
  // Sideband fields that a given stream does not use are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [USER_W-1:0]   tuser;
  logic [DEST_W-1:0]   tdest;
  /* verilator lint_on UNUSEDSIGNAL */

  modport src (output tvalid, output tdata, output tkeep, output tlast, output tuser, output tdest,
               input tready);
  modport dst (input tvalid, input tdata, input tkeep, input tlast, input tuser, input tdest,
               output tready);
  modport mon (input tvalid, input tdata, input tkeep, input tlast, input tuser, input tdest,
               input tready);
endinterface
