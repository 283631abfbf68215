// Round-robin pick of one slot's request into a registered request stage.
module ndp_disp_pick
  import ndp_pkg::*;
#(
    parameter int N      = 4,
    parameter int SLOT_W = 2,
    parameter int WIDTH  = 8,
    parameter int TAGS   = 0   // responses in flight; none: done at the handshake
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
    output logic [SLOT_W-1:0]            out_slot,
    input  logic                         rsp_valid,  // with TAGS, in request order
    output logic [     N-1:0]            done,       // one-hot, response or handshake of a request
    output logic                         tag_valid   // a response is owed
);

  localparam int SLOTS = 2 ** SLOT_W;  // every value of a slot index

  logic                         load;
  logic                         tag_ready;
  logic [     N-1:0]            pick;
  logic [SLOT_W-1:0]            pick_slot;
  logic [SLOT_W-1:0]            done_slot;
  logic                         done_valid;
  logic [ SLOTS-1:0][WIDTH-1:0] req_table;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ SLOTS-1:0]            done_table;  // entries from N up are never set
  /* verilator lint_on UNUSEDSIGNAL */

  assign load = (!out_valid || out_ready) && space && tag_ready && (|req);

  ndp_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(load),
      .grant  (pick)
  );

  assign pick_slot = SLOT_W'(onehot_index(64'(pick)));
  assign grant     = load ? pick : '0;

  // REQUEST STAGE
  // The table spans every value of the slot index, so a read never passes
  // its end when N is not a power of two. The extra entries read zero.
  always_comb begin
    req_table        = '0;
    req_table[N-1:0] = req_data;
  end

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
      out_data <= req_table[pick_slot];
      out_slot <= pick_slot;
    end
  end

  // RESPONSE TAGS
  if (TAGS > 0) begin : g_tags
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(TAGS+1)-1:0] tag_count;
    /* verilator lint_on UNUSEDSIGNAL */

    ndp_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(TAGS)
    ) u_tags (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_valid && out_ready),
        .in_ready (tag_ready),
        .in_data  (out_slot),
        .out_valid(tag_valid),
        .out_ready(rsp_valid),
        .out_data (done_slot),
        .count    (tag_count)
    );

    assign done_valid = rsp_valid;
  end else begin : g_no_tags
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_rsp;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_rsp = rsp_valid;
    assign tag_ready  = 1'b1;
    assign tag_valid  = 1'b0;
    assign done_slot  = out_slot;
    assign done_valid = out_valid && out_ready;
  end

  always_comb begin
    done_table            = '0;
    done_table[done_slot] = done_valid;
  end

  assign done = done_table[N-1:0];

endmodule
