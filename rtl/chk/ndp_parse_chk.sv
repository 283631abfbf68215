// Assertions on the ingress parser's handshakes, credits and frame alignment.
module ndp_parse_chk
  import ndp_pkg::*;
#(
    parameter int RESULT_DEPTH = 16,
    parameter int CREDIT_W     = 5
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      rx_tvalid,
    input logic                      rx_tready,
    input logic                      rx_tlast,
    input logic       [  KEEP_W-1:0] rx_tkeep,
    input logic                      pbuf_valid,
    input logic                      pbuf_ready,
    input logic                      pbuf_last,
    input logic       [         6:0] pbuf_bytes,
    input logic       [  DATA_W-1:0] pbuf_data,
    input logic                      pbuf_done,
    input logic                      desc_valid,
    input logic                      desc_ready,
    input desc_t                     desc_data,
    input logic                      cmd_valid,
    input logic                      cmd_ready,
    input frame_cmd_t                cmd_data,
    input logic       [CREDIT_W-1:0] credits_used,
    input logic       [CREDIT_W-1:0] desc_count,
    input logic       [CREDIT_W-1:0] cmd_count,
    input logic                      desc_in_ready,
    input logic                      cmd_in_ready,
    input logic                      merge_valid,
    input logic                      merge_to_desc,
    input logic                      hdr_valid,
    input logic                      side_valid,
    input logic                      frame_end,
    input logic                      frame_cut
);

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  // RESET
  // The ingress ready is low at every edge of reset. The valids to other units
  // come from registers, which clear at the first edge.
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !rx_tready);

  a_valids_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
    !rst_n ##1 !rst_n |-> !pbuf_valid && !desc_valid && !cmd_valid);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // The hold rules start only at an edge that samples rst_n high, because at a
  // reset edge the disable can already see the testbench release rst_n.

  // INGRESS STREAM
  a_rx_keep_full :
  assert property (rx_tvalid && !rx_tlast |-> &rx_tkeep);

  a_rx_keep_contiguous :
  assert property (rx_tvalid && rx_tlast |-> rx_tkeep != '0 && (rx_tkeep & (rx_tkeep + 1'b1)) == '0);

  a_rx_hold :
  assert property (rst_n && rx_tvalid && !rx_tready |=> rx_tvalid);

  // PACKET BUFFER WRITE
  a_pbuf_hold :
  assert property (rst_n && pbuf_valid && !pbuf_ready |=> pbuf_valid && $stable(
      pbuf_data
  ) && $stable(
      pbuf_last
  ) && $stable(
      pbuf_bytes
  ));

  a_pbuf_bytes :
  assert property (pbuf_valid && pbuf_last |-> pbuf_bytes >= 7'd1 && pbuf_bytes <= 7'd64);

  // The edge before must be out of reset, so the first edge after one is not judged.
  a_pbuf_done_follows_last :
  assert property ($past(rst_n) && pbuf_done |-> $past(pbuf_valid && pbuf_ready && pbuf_last));

  a_pbuf_done_in_time :
  assert property (frame_end && !frame_cut |-> pbuf_done);

  // RESULTS
  a_desc_hold :
  assert property (rst_n && desc_valid && !desc_ready |=> desc_valid && $stable(desc_data));

  a_cmd_hold :
  assert property (rst_n && cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd_data));

  a_desc_key_canonical :
  assert property (desc_valid |-> {desc_data.key.addr_lo, desc_data.key.port_lo} <=
                                  {desc_data.key.addr_hi, desc_data.key.port_hi});

  // ENDPOINT ADDRESS OFFSETS
  a_desc_offsets_v4 :
  assert property (desc_valid && !desc_data.is_v6 |->
                   desc_data.src_off == desc_data.l3_off + 8'd12 &&
                   desc_data.dst_off == desc_data.l3_off + 8'd16);

  // endpoint addresses from the Source field on, ending in the window
  a_desc_offsets_v6 :
  assert property (desc_valid && desc_data.is_v6 |->
                   desc_data.src_off >= desc_data.l3_off + 8'd8 &&
                   desc_data.dst_off >= desc_data.l3_off + 8'd24 &&
                   desc_data.src_off != desc_data.dst_off &&
                   desc_data.src_off <= 8'd240 && desc_data.dst_off <= 8'd240);

  a_cmd_fields :
  assert property (cmd_valid |-> !cmd_data.pinned && !cmd_data.counted && cmd_data.entry == '0 &&
                   cmd_data.bypass == (cmd_data.reason inside {RSN_NON_IP, RSN_NON_TCP}));

  a_credit_bound :
  assert property (credits_used <= CREDIT_W'(RESULT_DEPTH));

  a_credit_covers_fifos :
  assert property (desc_count + cmd_count <= credits_used);

  a_desc_room :
  assert property (merge_valid && merge_to_desc |-> desc_in_ready);

  a_cmd_room :
  assert property (merge_valid && !merge_to_desc |-> cmd_in_ready);

  a_decode_aligned :
  assert property (hdr_valid == side_valid);

  // COVERAGE
  c_frame_cut :
  cover property (frame_end && frame_cut);

  c_credits_spent :
  cover property (credits_used == CREDIT_W'(RESULT_DEPTH) && rx_tvalid);

  c_two_results :
  cover property (desc_valid && desc_ready && cmd_valid && cmd_ready);

  c_home_address :
  cover property (desc_valid && desc_ready && desc_data.is_v6 &&
                  desc_data.src_off != desc_data.l3_off + 8'd8);

  c_final_destination :
  cover property (desc_valid && desc_ready && desc_data.is_v6 &&
                  desc_data.dst_off != desc_data.l3_off + 8'd24);

endmodule

bind ndp_parse ndp_parse_chk #(
    .RESULT_DEPTH(RESULT_DEPTH),
    .CREDIT_W    (CREDIT_W)
) u_ndp_parse_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_tvalid    (rx.tvalid),
    .rx_tready    (rx.tready),
    .rx_tlast     (rx.tlast),
    .rx_tkeep     (rx.tkeep),
    .pbuf_valid   (pbuf_wr.valid),
    .pbuf_ready   (pbuf_wr.ready),
    .pbuf_last    (pbuf_wr.last),
    .pbuf_bytes   (pbuf_wr.bytes),
    .pbuf_data    (pbuf_wr.data),
    .pbuf_done    (pbuf_wr.done),
    .desc_valid   (desc.valid),
    .desc_ready   (desc.ready),
    .desc_data    (desc.data),
    .cmd_valid    (frame_cmd.valid),
    .cmd_ready    (frame_cmd.ready),
    .cmd_data     (frame_cmd.data),
    .credits_used (credits_used),
    .desc_count   (desc_count),
    .cmd_count    (cmd_count),
    .desc_in_ready(desc_in_ready),
    .cmd_in_ready (cmd_in_ready),
    .merge_valid  (m1_valid),
    .merge_to_desc(to_desc),
    .hdr_valid    (hdr_valid),
    .side_valid   (side_valid[SIDE_DELAY-1]),
    .frame_end    (p1_valid),
    .frame_cut    (p1_cut)
);
