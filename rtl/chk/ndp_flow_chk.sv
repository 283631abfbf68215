// Invariants of the flow table: pins, victims, keys, MSHRs and queues.
module ndp_flow_chk
  import ndp_pkg::*;
  import ndp_flow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SET PIPELINE
    input logic                  pin_op,
    input logic      [PIN_W-1:0] pin_count,
    input logic                  install_take,
    input logic      [PIN_W-1:0] victim_pin,
    input logic                  victim_valid,
    input logic      [ WAYS-1:0] set_valid,
    input logic      [      1:0] victim,
    input set_tag_t              set_tag,
    input flow_key_t             install_key,
    input logic                  pinned_replay,
    input logic                  hit_op,
    input logic      [ WAYS-1:0] hit_vec,
    input logic                  cmd_valid,
    input logic                  cmd_ready,
    input logic                  park_en,
    input logic                  park_new,
    input logic                  park_free_valid,

    // MSHR FILE
    input logic                              alloc_en,
    input logic [BUCKET_W-1:0]               alloc_bucket,
    input logic [   MSHRS-1:0]               mshr_valid,
    input logic [   MSHRS-1:0][BUCKET_W-1:0] mshr_bucket,
    input logic                              mshr_free_valid,

    // RESULT CHANNEL
    input logic    lookup_valid,
    input logic    lookup_ready,
    input lookup_t lookup_data,

    // DRAM
    input logic                arvalid,
    input logic                arready,
    input logic [AXI_ID_W-1:0] arid,
    input logic                awvalid,
    input logic                awready,
    input logic [AXI_ID_W-1:0] awid
);

  logic [MSHRS-1:0] alloc_match;
  logic [ WAYS-1:0] key_dup;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      alloc_match[m] = mshr_valid[m] && mshr_bucket[m] == alloc_bucket;
    end
    for (int w = 0; w < WAYS; w++) begin
      key_dup[w] = 2'(w) != victim && set_valid[w] && set_tag.way[w].key == install_key;
    end
  end

  // PINS
  a_pin_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pin_op |-> pin_count != '0);

  a_victim_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n) install_take && victim_valid |-> victim_pin == '0);

  // KEYS
  a_key_unique :
  assert property (@(posedge clk) disable iff (!rst_n) install_take |-> key_dup == '0);

  // the installed flow's first packet holds the pin taken at install
  a_pinned_replay_hits :
  assert property (@(posedge clk) disable iff (!rst_n) pinned_replay |-> hit_vec != '0);

  a_hit_unique :
  assert property (@(posedge clk) disable iff (!rst_n) hit_op |-> $onehot0(hit_vec));

  // MSHRS
  a_one_mshr_per_bucket :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_en |-> alloc_match == '0);

  a_mshr_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_en |-> mshr_free_valid);

  // QUEUES
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_en && park_new |-> park_free_valid);

  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> cmd_ready);

  // RESULT CHANNEL
  a_lookup_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup_data
  ));

  // DRAM IDS
  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> arid[AXI_ID_W-1] == 1'b0 && {1'b0, arid[AXI_ID_W-2:0]} < AXI_ID_W'(MSHRS));

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awid == CLEAR_ID || awid < AXI_ID_W'(WB_SLOTS));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      arid
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awid
  ));

endmodule

bind ndp_flow ndp_flow_chk u_flow_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pin_op(u_tags.stage2.op == ndp_flow_pkg::OP_PIN_REL),
    .pin_count(u_tags.stage2_meta.way[u_tags.stage2.way].pin),
    .install_take(u_tags.install_take),
    .victim_pin(u_tags.stage2_meta.way[u_tags.victim].pin),
    .victim_valid(u_tags.victim_valid),
    .set_valid(u_tags.set_valid),
    .victim(u_tags.victim),
    .set_tag(u_tags.stage2_tag),
    .install_key(u_tags.stage2_install_key),
    .pinned_replay(u_tags.stage2.op == ndp_flow_pkg::OP_REPLAY && u_tags.stage2.replay.pinned),
    .hit_op         (u_tags.stage2.op == ndp_flow_pkg::OP_NEW ||
                   u_tags.stage2.op == ndp_flow_pkg::OP_REPLAY),
    .hit_vec(u_tags.hit_vec),
    .cmd_valid(cmd_valid),
    .cmd_ready(u_store.cmd_ready),
    .park_en(park_en),
    .park_new(park_new),
    .park_free_valid(park_free_valid),
    .alloc_en(alloc_en),
    .alloc_bucket(alloc_bucket),
    .mshr_valid(mshr_valid),
    .mshr_bucket(mshr_bucket),
    .mshr_free_valid(mshr_free_valid),
    .lookup_valid(lookup.valid),
    .lookup_ready(lookup.ready),
    .lookup_data(lookup.data),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid(axi.arid),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid(axi.awid)
);
