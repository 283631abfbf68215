// Pipelined binary adder tree for the unfolded one's complement sums.
module ndp_parse_sum #(
    parameter int N                = 8,
    parameter int W                = 24,
    parameter int LEVELS_PER_STAGE = 2
) (
    input  logic                clk,
    input  logic [N-1:0][W-1:0] in_word,
    output logic [W-1:0]        out_sum
);

  localparam int LEVELS = $clog2(N);
  localparam int SIZE = 1 << LEVELS;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int OUTS = SIZE >> (level + 1);
    localparam bit REGISTERED = ((level + 1) % LEVELS_PER_STAGE == 0) || (level + 1 == LEVELS);

    logic [W-1:0] operand[2*OUTS];
    logic [W-1:0] sum    [  OUTS];

    // OPERANDS
    if (level == 0) begin : g_leaves
      for (genvar i = 0; i < SIZE; i++) begin : g_leaf
        if (i < N) begin : g_word
          assign operand[i] = in_word[i];
        end else begin : g_pad
          assign operand[i] = '0;
        end
      end
    end else begin : g_inner
      assign operand = g_level[level-1].sum;
    end

    // ADDERS
    for (genvar i = 0; i < OUTS; i++) begin : g_node
      if (REGISTERED) begin : g_reg
        always_ff @(posedge clk) begin
          sum[i] <= operand[2*i] + operand[2*i+1];
        end
      end else begin : g_comb
        assign sum[i] = operand[2*i] + operand[2*i+1];
      end
    end

    if (level == LEVELS - 1) begin : g_root
      assign out_sum = sum[0];
    end
  end

endmodule
