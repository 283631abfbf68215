// Valid/ready channel carrying one packed payload.
interface ndp_hs_if #(
  parameter type T = logic
) (
  // Clock and reset serve the checkers bound where the interface is instantiated.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk,
  input logic rst_n
  /* verilator lint_on UNUSEDSIGNAL */
);
  logic valid;
  logic ready;
  T     data;

  modport src (output valid, output data, input ready);
  modport dst (input valid, input data, output ready);
  modport mon (input valid, input data, input ready);
endinterface
