// Valid/ready rules of one channel.
module ndp_chk_hs #(
  parameter int WIDTH = 1
) (
  input logic             clk,
  input logic             rst_n,
  input logic             valid,
  input logic             ready,
  input logic [WIDTH-1:0] data
);

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  // HOLD UNTIL TAKEN
  // The sampled rst_n keeps an attempt from starting at a reset edge, where
  // the disable can already see the testbench release rst_n.
  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && valid && !ready |=> valid);

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && valid && !ready |=> $stable(data));

  // KNOWN CONTROL
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(valid));

endmodule
