// Flow table: keyed hash, context cache, misses, write-back and table clear.
module ndp_flow
  import ndp_pkg::*;
  import ndp_flow_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  cfg_t                          cfg,
    input  logic             [TIME_W-1:0] now,
           ndp_hs_if.dst                  desc,
           ndp_hs_if.src                  lookup,
           ndp_hs_if.dst                  tcp_wr,
           ndp_hs_if.dst                  pin_rel,
           ndp_hs_if.dst                  reset_cmd,
           ndp_sctx_if.dst                sctx,
           ndp_axi_if.master              axi,
    input  logic                          clear_start,
    output logic                          clear_busy,
    output logic                          fill_valid,
    output fill_t                         fill,
    output logic                          hit_evt,
    output logic                          miss_evt,
           ndp_hs_if.dst                  reentry,
    output logic                          table_error,
    output logic                          table_error_evt,
    output logic                          aged_evt
);

  // HASH TO SET PIPELINE
  logic                                   hashed_valid;
  logic                                   hashed_ready;
  desc_t                                  hashed_desc;
  logic      [        31:0]               hashed_hash;

  // SET PIPELINE AND MSHR FILE
  logic                                   tcp_to_tags;
  logic                                   pin_to_tags;
  logic                                   store_tcp_ready;
  logic                                   replay_valid;
  replay_t                                replay_req;
  logic                                   replay_grant;
  desc_t                                  replay_desc;
  logic                                   install_valid;
  install_t                               install_req;
  logic                                   install_grant;
  flow_key_t                              install_key;
  logic      [   MSHRS-1:0]               mshr_valid;
  logic      [   MSHRS-1:0][BUCKET_W-1:0] mshr_bucket;
  logic      [   MSHRS-1:0]               mshr_walk;
  logic      [   MSHRS-1:0]               mshr_reading;
  logic                                   mshr_free_valid;
  logic      [  MSHR_W-1:0]               mshr_free_idx;
  logic                                   park_free_valid;
  logic      [  PARK_W-1:0]               park_free_slot;
  logic                                   park_en;
  logic                                   park_new;
  logic                                   park_ovf;
  logic                                   replay_free;
  logic                                   replay_ovf;
  logic                                   ovf_busy;
  logic                                   ovf_walk;
  logic                                   alloc_en;
  logic      [  MSHR_W-1:0]               park_mshr;
  logic      [  PARK_W-1:0]               park_slot;
  desc_t                                  park_desc;
  logic      [BUCKET_W-1:0]               alloc_bucket;
  logic      [    WAYS-1:0]               alloc_cached;
  logic                                   replay_done;
  logic                                   replay_repark;
  logic      [  MSHR_W-1:0]               replay_mshr;
  logic      [  PARK_W-1:0]               replay_slot;
  flow_key_t                              replay_done_key;
  logic                                   replay_done_syn;
  logic                                   install_done;
  logic                                   install_ok;
  logic      [  MSHR_W-1:0]               install_mshr;
  logic                                   evict_en;
  logic      [BUCKET_W-1:0]               evict_bucket;
  logic      [         1:0]               evict_dway;
  logic                                   evict_dirty;
  logic                                   pin_evt;
  logic      [   SET_W-1:0]               pin_evt_set;

  // WRITE-BACK BUFFER
  logic                                   wb_free_valid;
  logic      [    WB_W-1:0]               wb_free_slot;
  logic                                   wb_free_evt;
  logic                                   wb_alloc_en;
  wb_alloc_t                              wb_alloc;
  logic      [WB_SLOTS-1:0]               wb_busy;
  logic      [WB_SLOTS-1:0][BUCKET_W-1:0] wb_bucket;
  logic                                   wb_rec_valid;
  logic      [    WB_W-1:0]               wb_rec_slot;
  tcp_ctx_t                               wb_rec_tcp;
  scan_ctx_t                              wb_rec_scan;

  // RECORD STORE
  logic                                   cmd_valid;
  cmd_t                                   cmd;
  logic      [         2:0]               cmd_space;
  logic                                   st_dirty_en;
  logic      [ ENTRY_W-1:0]               st_dirty_entry;
  logic                                   rec_re;
  logic      [  MSHR_W-1:0]               rec_ridx;
  logic      [RECORD_W-1:0]               rec_rdata;

  // STATUS
  logic                                   clear_inval;
  logic                                   tags_idle;
  logic                                   mshr_idle;
  logic                                   store_idle;

  ndp_flow_hash u_hash (
      .clk      (clk),
      .rst_n    (rst_n),
      .hash_key (cfg.hash_key),
      .in_valid (desc.valid),
      .in_ready (desc.ready),
      .in_desc  (desc.data),
      .out_valid(hashed_valid),
      .out_ready(hashed_ready),
      .out_desc (hashed_desc),
      .out_hash (hashed_hash)
  );

  // A pin release waits while a TCP write is offered, even one the store
  // holds back for a fill, so that a packet's cell add lands before its
  // release and the entry cannot be refilled in between.
  assign tcp_to_tags  = tcp_wr.valid && store_tcp_ready;
  assign tcp_wr.ready = store_tcp_ready;
  assign pin_to_tags  = pin_rel.valid && !tcp_wr.valid;

  ndp_flow_tags u_tags (
      .clk            (clk),
      .rst_n          (rst_n),
      .bucket_log2    (cfg.bucket_log2),
      .now            (now),
      .new_valid      (hashed_valid),
      .new_ready      (hashed_ready),
      .new_desc       (hashed_desc),
      .new_hash       (hashed_hash),
      .tcp_valid      (tcp_to_tags),
      .tcp_data       (tcp_wr.data),
      .pin_valid      (pin_to_tags),
      .pin_ready      (pin_rel.ready),
      .pin_data       (pin_rel.data),
      .reset_valid    (reset_cmd.valid),
      .reset_ready    (reset_cmd.ready),
      .reset_data     (reset_cmd.data),
      .reentry_valid  (reentry.valid),
      .reentry_ready  (reentry.ready),
      .reentry_data   (reentry.data),
      .replay_valid   (replay_valid),
      .replay_req     (replay_req),
      .replay_grant   (replay_grant),
      .replay_desc    (replay_desc),
      .install_valid  (install_valid),
      .install_req    (install_req),
      .install_grant  (install_grant),
      .install_key    (install_key),
      .mshr_valid     (mshr_valid),
      .mshr_bucket    (mshr_bucket),
      .mshr_walk      (mshr_walk),
      .mshr_free_valid(mshr_free_valid),
      .mshr_free_idx  (mshr_free_idx),
      .park_free_valid(park_free_valid),
      .park_free_slot (park_free_slot),
      .park_en        (park_en),
      .park_new       (park_new),
      .park_ovf       (park_ovf),
      .ovf_busy       (ovf_busy),
      .ovf_walk       (ovf_walk),
      .replay_free    (replay_free),
      .replay_ovf     (replay_ovf),
      .alloc_en       (alloc_en),
      .park_mshr      (park_mshr),
      .park_slot      (park_slot),
      .park_desc      (park_desc),
      .alloc_bucket   (alloc_bucket),
      .alloc_cached   (alloc_cached),
      .replay_done    (replay_done),
      .replay_repark  (replay_repark),
      .replay_mshr    (replay_mshr),
      .replay_slot    (replay_slot),
      .replay_done_key(replay_done_key),
      .replay_done_syn(replay_done_syn),
      .install_done   (install_done),
      .install_ok     (install_ok),
      .install_mshr   (install_mshr),
      .evict_en       (evict_en),
      .evict_bucket   (evict_bucket),
      .evict_dway     (evict_dway),
      .evict_dirty    (evict_dirty),
      .pin_evt        (pin_evt),
      .pin_evt_set    (pin_evt_set),
      .wb_free_valid  (wb_free_valid),
      .wb_free_slot   (wb_free_slot),
      .wb_alloc_en    (wb_alloc_en),
      .wb_alloc       (wb_alloc),
      .cmd_valid      (cmd_valid),
      .cmd            (cmd),
      .cmd_space      (cmd_space),
      .st_dirty_en    (st_dirty_en),
      .st_dirty_entry (st_dirty_entry),
      .clear_inval    (clear_inval),
      .idle           (tags_idle),
      .hit_evt        (hit_evt),
      .miss_evt       (miss_evt)
  );

  ndp_flow_mshr u_mshr (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .now            (now),
      .mshr_valid     (mshr_valid),
      .mshr_bucket    (mshr_bucket),
      .mshr_walk      (mshr_walk),
      .mshr_reading   (mshr_reading),
      .mshr_free_valid(mshr_free_valid),
      .mshr_free_idx  (mshr_free_idx),
      .park_free_valid(park_free_valid),
      .park_free_slot (park_free_slot),
      .park_en        (park_en),
      .park_new       (park_new),
      .park_ovf       (park_ovf),
      .ovf_busy       (ovf_busy),
      .ovf_walk       (ovf_walk),
      .replay_free    (replay_free),
      .replay_ovf     (replay_ovf),
      .alloc_en       (alloc_en),
      .park_mshr      (park_mshr),
      .park_slot      (park_slot),
      .park_desc      (park_desc),
      .alloc_bucket   (alloc_bucket),
      .alloc_cached   (alloc_cached),
      .replay_done    (replay_done),
      .replay_repark  (replay_repark),
      .replay_mshr    (replay_mshr),
      .replay_slot    (replay_slot),
      .replay_done_key(replay_done_key),
      .replay_done_syn(replay_done_syn),
      .install_done   (install_done),
      .install_ok     (install_ok),
      .install_mshr   (install_mshr),
      .evict_en       (evict_en),
      .evict_bucket   (evict_bucket),
      .evict_dway     (evict_dway),
      .evict_dirty    (evict_dirty),
      .pin_evt        (pin_evt),
      .pin_evt_set    (pin_evt_set),
      .replay_valid   (replay_valid),
      .replay_req     (replay_req),
      .replay_grant   (replay_grant),
      .replay_desc    (replay_desc),
      .install_valid  (install_valid),
      .install_req    (install_req),
      .install_grant  (install_grant),
      .install_key    (install_key),
      .wb_busy        (wb_busy),
      .wb_bucket      (wb_bucket),
      .wb_free_evt    (wb_free_evt),
      .rec_re         (rec_re),
      .rec_ridx       (rec_ridx),
      .rec_rdata      (rec_rdata),
      .arvalid        (axi.arvalid),
      .arready        (axi.arready),
      .arid           (axi.arid),
      .araddr         (axi.araddr),
      .arlen          (axi.arlen),
      .arsize         (axi.arsize),
      .arburst        (axi.arburst),
      .rvalid         (axi.rvalid),
      .rid            (axi.rid),
      .rdata          (axi.rdata),
      .rlast          (axi.rlast),
      .rready         (axi.rready),
      .idle           (mshr_idle)
  );

  ndp_flow_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_state   (cfg.start_state),
      .generation    (cfg.generation),
      .cmd_valid     (cmd_valid),
      .cmd           (cmd),
      .cmd_space     (cmd_space),
      .tcp_valid     (tcp_wr.valid),
      .tcp_ready     (store_tcp_ready),
      .tcp_data      (tcp_wr.data),
      .sctx          (sctx),
      .st_dirty_en   (st_dirty_en),
      .st_dirty_entry(st_dirty_entry),
      .rec_re        (rec_re),
      .rec_ridx      (rec_ridx),
      .rec_rdata     (rec_rdata),
      .wb_rec_valid  (wb_rec_valid),
      .wb_rec_slot   (wb_rec_slot),
      .wb_rec_tcp    (wb_rec_tcp),
      .wb_rec_scan   (wb_rec_scan),
      .fill_valid    (fill_valid),
      .fill          (fill),
      .out_valid     (lookup.valid),
      .out_ready     (lookup.ready),
      .out_data      (lookup.data),
      .idle          (store_idle)
  );

  ndp_flow_wb u_wb (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .alloc_en    (wb_alloc_en),
      .alloc       (wb_alloc),
      .free_valid  (wb_free_valid),
      .free_slot   (wb_free_slot),
      .free_evt    (wb_free_evt),
      .busy        (wb_busy),
      .busy_bucket (wb_bucket),
      .mshr_reading(mshr_reading),
      .mshr_bucket (mshr_bucket),
      .rec_valid   (wb_rec_valid),
      .rec_slot    (wb_rec_slot),
      .rec_tcp     (wb_rec_tcp),
      .rec_scan    (wb_rec_scan),
      .clear_start (clear_start),
      .unit_idle   (tags_idle && mshr_idle && store_idle),
      .clear_busy  (clear_busy),
      .clear_inval (clear_inval),
      .awvalid     (axi.awvalid),
      .awready     (axi.awready),
      .awid        (axi.awid),
      .awaddr      (axi.awaddr),
      .awlen       (axi.awlen),
      .awsize      (axi.awsize),
      .awburst     (axi.awburst),
      .wvalid      (axi.wvalid),
      .wready      (axi.wready),
      .wdata       (axi.wdata),
      .wstrb       (axi.wstrb),
      .wlast       (axi.wlast),
      .bvalid      (axi.bvalid),
      .bid         (axi.bid),
      .bready      (axi.bready)
  );

  // TABLE ERRORS (not built)
  assign table_error     = 1'b0;
  assign table_error_evt = 1'b0;
  assign aged_evt        = 1'b0;

endmodule
