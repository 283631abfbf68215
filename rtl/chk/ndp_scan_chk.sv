// Port checks of the scan engine array.
module ndp_scan_chk
  import ndp_pkg::*;
#(
    parameter int VQ_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,

    // PACKET BUFFER READS
    input logic                req_valid,
    input logic                req_ready,
    input logic [  CELL_W-1:0] req_cell,
    input logic [         1:0] req_beat,
    input logic [ENGINE_W-1:0] req_tag,
    input logic                rsp_valid,
    input logic [ENGINE_W-1:0] rsp_tag,

    // VERDICTS
    input logic     verdict_valid,
    input logic     verdict_ready,
    input verdict_t verdict_data,

    // TABLES AND SWAP
    input logic                   wr_valid,
    input tab_sel_e               wr_sel,
    input logic                   pause_req,
    input logic                   pause,
    input logic                   paused,
    input logic                   swap,
    input logic     [  GEN_W-1:0] tab_generation,
    input logic     [STATE_W-1:0] tab_start_state,
    input logic     [  GEN_W-1:0] cfg_generation,
    input logic     [STATE_W-1:0] cfg_start_state,
    input logic     [ENGINES-1:0] decide,

    // CLASS MAP
    input logic                      cmap_we,
    input logic [                1:0] cmap_word,
    input logic [255:0][CLASS_W-1:0] cmap_next,

    // INTERNAL ARBITRATION
    input logic [ENGINES-1:0] rd_req_ready,
    input logic [ENGINES-1:0] out_ready,
    input logic [VQ_COUNT_W-1:0] vq_count
);

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  localparam logic [ENGINE_W-1:0] ENGINE_COUNT = ENGINE_W'(ENGINES);
  localparam logic [2:0] MATCH_SLOTS = 3'(MAX_MATCHES);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // The disable reads rst_n as it is now, not as sampled. Properties that
  // look back an edge or start a |=> attempt are also gated on sampled rst_n,
  // so that a reset of one edge is not judged against the edge after it.

  // READ REQUESTS
  a_req_hold :
  assert property (rst_n && req_valid && !req_ready |=> req_valid);
  a_req_stable :
  assert property (rst_n && req_valid && !req_ready |=> $stable({req_cell, req_beat, req_tag}));
  a_req_tag :
  assert property (req_valid |-> req_tag < ENGINE_COUNT);
  a_rsp_tag :
  assert property (rsp_valid |-> rsp_tag < ENGINE_COUNT);
  a_rd_grant :
  assert property ($onehot0(rd_req_ready));

  // VERDICTS
  a_verdict_queue :
  assert property (verdict_valid == (vq_count != '0));
  a_verdict_hold :
  assert property (rst_n && verdict_valid && !verdict_ready |=> verdict_valid);
  a_verdict_stable :
  assert property (rst_n && verdict_valid && !verdict_ready |=> $stable(verdict_data));
  a_verdict_grant :
  assert property ($onehot0(out_ready));
  a_verdict_n_match :
  assert property (verdict_valid |-> verdict_data.n_match <= MATCH_SLOTS);
  a_verdict_halted :
  assert property (verdict_valid && verdict_data.halted |-> verdict_data.reason == RSN_NO_IMAGE);
  a_verdict_overflow :
  assert property (verdict_valid && verdict_data.overflow |-> verdict_data.n_match == MATCH_SLOTS);

  // TABLE WRITES
  // Rows are written and the small tables switched only while the tables are
  // released to the loader. The small tables go to the bank not in use.
  a_row_paused :
  assert property (wr_valid && (wr_sel == TW_ROW) |-> paused);
  a_swap_paused :
  assert property (swap |-> paused);
  a_paused_req :
  assert property ($past(rst_n) && paused |-> $past(pause_req));

  // GENERATION AND START STATE
  // Every job is decided, and every scan started, with the generation and
  // start state of the tables as loaded, and never during a pause.
  a_decide_view :
  assert property (|decide |-> (cfg_generation == tab_generation) &&
                               (cfg_start_state == tab_start_state));
  a_decide_pause :
  assert property (|decide |-> !pause && !paused);
  a_view_paused :
  assert property ($past(rst_n) && ($changed(tab_generation) || $changed(tab_start_state)) |->
                   $past(paused));
  c_swap :
  cover property (swap);

  // CLASS MAP
  // Each lane of a written class-map word holds a known class. Two-state
  // models cannot see a lane written from bits past the end of the data, so
  // this check acts only in a four-state simulator.
  for (genvar word = 0; word < 4; word++) begin : g_cmap_word
    a_cmap_known :
    assert property (rst_n && cmap_we && cmap_word == word |=>
                     !$isunknown(cmap_next[word*KEEP_W+:KEEP_W]));
  end

endmodule

bind ndp_scan ndp_scan_chk #(
    .VQ_COUNT_W(VQ_COUNT_W)
) u_scan_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (pbuf_rd.req_valid),
    .req_ready      (pbuf_rd.req_ready),
    .req_cell       (pbuf_rd.req_cell),
    .req_beat       (pbuf_rd.req_beat),
    .req_tag        (pbuf_rd.req_tag),
    .rsp_valid      (pbuf_rd.rsp_valid),
    .rsp_tag        (pbuf_rd.rsp_tag),
    .verdict_valid  (verdict.valid),
    .verdict_ready  (verdict.ready),
    .verdict_data   (verdict.data),
    .wr_valid       (tab.wr_valid),
    .wr_sel         (tab.wr_sel),
    .pause_req      (tab.pause_req),
    .pause          (pause),
    .paused         (tab.paused),
    .swap           (tab.swap),
    .tab_generation (tab.generation),
    .tab_start_state(tab.start_state),
    .cfg_generation (cfg.generation),
    .cfg_start_state(cfg.start_state),
    .decide         (engine_decide),
    .cmap_we        (cmap_we),
    .cmap_word      (wr_index[1:0]),
    .cmap_next      (cmap_next),
    .rd_req_ready   (rd_req_ready),
    .out_ready      (out_ready),
    .vq_count       (vq_count)
);
