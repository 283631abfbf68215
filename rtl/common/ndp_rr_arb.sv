// Round-robin arbiter with a combinational one-hot grant.
module ndp_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant
);

  logic [N-1:0] mask;  // requesters at or after the pointer
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // LOWEST SET BIT, MASKED FIRST
  assign masked_req   = req & mask;
  assign masked_grant = masked_req & (~masked_req + N'(1));
  assign plain_grant  = req & (~req + N'(1));
  assign grant        = (|masked_req) ? masked_grant : plain_grant;

  // POINTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && (|grant)) begin
      mask <= ~((grant - N'(1)) | grant);
    end
  end

endmodule
