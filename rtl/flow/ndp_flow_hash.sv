// Toeplitz hash of the canonical key, two pipeline stages.
module ndp_flow_hash
  import ndp_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic  [319:0] hash_key,
    input  logic          in_valid,
    output logic          in_ready,
    input  desc_t         in_desc,
    output logic          out_valid,
    input  logic          out_ready,
    output desc_t         out_desc,
    output logic  [ 31:0] out_hash
);

  localparam int GROUPS = KEY_W / 32;

  logic         advance;
  logic         stage1_valid;
  desc_t        stage1_desc;
  logic  [31:0] partial      [GROUPS];
  logic  [31:0] partial_q    [GROUPS];
  logic  [31:0] hash_next;

  assign advance  = !out_valid || out_ready;
  assign in_ready = advance;

  // PARTIAL SUMS, 32 KEY BITS EACH
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      partial[g] = '0;
      for (int b = 0; b < 32; b++) begin
        if (in_desc.key[KEY_W-1-(32*g+b)]) begin
          partial[g] = partial[g] ^ hash_key[319-(32*g+b)-:32];
        end
      end
    end
  end

  always_comb begin
    hash_next = '0;
    for (int g = 0; g < GROUPS; g++) begin
      hash_next = hash_next ^ partial_q[g];
    end
  end

  // STAGES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      out_valid    <= 1'b0;
    end else if (advance) begin
      stage1_valid <= in_valid;
      out_valid    <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage1_desc <= in_desc;
      partial_q   <= partial;
      out_desc    <= stage1_desc;
      out_hash    <= hash_next;
    end
  end

endmodule
