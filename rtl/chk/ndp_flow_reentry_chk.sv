// Rules of the re-entry of held segments into the set pipeline.
module ndp_flow_reentry_chk
  import ndp_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   reentry_op,  // stage 2 holds a re-entry
    input logic                   way_valid,
    input logic       [PIN_W-1:0] way_pin,
    input logic                   meta_we,
    input logic                   cmd_valid,
    input lk_status_e             cmd_status
);

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  // The held segment's own pin keeps its entry cached, so a re-entry finds
  // the entry valid and pinned and changes no count.
  a_reentry_pinned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    reentry_op |-> way_valid && (way_pin != '0));

  a_reentry_no_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reentry_op |-> !meta_we);

  a_reentry_lookup :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    reentry_op |-> cmd_valid && (cmd_status == LK_REENTRY));

endmodule

bind ndp_flow_tags ndp_flow_reentry_chk u_ndp_flow_reentry_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .reentry_op(stage2.op == ndp_flow_pkg::OP_REENTRY),
    .way_valid (set_valid[stage2.way]),
    .way_pin   (stage2_meta.way[stage2.way].pin),
    .meta_we   (meta_we),
    .cmd_valid (cmd_valid),
    .cmd_status(cmd.status)
);
