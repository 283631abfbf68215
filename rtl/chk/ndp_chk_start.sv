// Start-up guard: set by the first clock edge that sees rst_n low.
module ndp_chk_start (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen
);

  // The simulator can count a clock edge before the testbench drives rst_n,
  // with the design at its random initial state. The checkers gate on this
  // flop as well as on rst_n so that such an edge is not judged.
  logic seen;

  initial seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b1;
    end
  end

  assign reset_seen = seen;

endmodule
