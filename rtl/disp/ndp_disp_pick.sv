// Round-robin pick of one slot's request into a registered request stage.
module ndp_disp_pick #(
    parameter int N      = 4,
    parameter int SLOT_W = 2,
    parameter int WIDTH  = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [     N-1:0]            req,
    input  logic [     N-1:0][WIDTH-1:0] req_data,
    input  logic                         space,      // room downstream of the stage
    input  logic                         out_ready,
    output logic [     N-1:0]            grant,      // one-hot, in the cycle a request is taken
    output logic                         out_valid,
    output logic [ WIDTH-1:0]            out_data,
    output logic [SLOT_W-1:0]            out_slot
);

  logic              load;
  logic [     N-1:0] pick;
  logic [SLOT_W-1:0] pick_slot;

  assign load = (!out_valid || out_ready) && space && (|req);

  ndp_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(load),
      .grant  (pick)
  );

  // GRANT INDEX
  always_comb begin
    pick_slot = '0;
    for (int e = 0; e < N; e++) begin
      if (pick[e]) begin
        pick_slot = SLOT_W'(e);
      end
    end
  end

  assign grant = load ? pick : '0;

  // REQUEST STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_data <= req_data[pick_slot];
      out_slot <= pick_slot;
    end
  end

endmodule
