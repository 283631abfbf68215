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
    output logic                          ends_req_valid,    // ends of a victim, from ndp_act
    input  logic                          ends_req_ready,
    output logic             [ENTRY_W-1:0] ends_req_entry,
    input  logic                          ends_rsp_valid,
    input  ends_rsp_t                     ends_rsp,
    output logic                          hit_evt,
    output logic                          miss_evt,
           ndp_hs_if.dst                  reentry,
    output logic                          table_error,
    output logic                          table_error_evt,
    output logic                          aged_evt,
    output logic                          sweep_free_valid,  // idle pinned way, free its segments
    output logic             [ENTRY_W-1:0] sweep_free_entry
);

  // HASH TO SET PIPELINE
  logic                      hashed_valid;
  logic                      hashed_ready;
  desc_t                     hashed_desc;
  logic       [        31:0] hashed_hash;

  // SET PIPELINE AND MSHR FILE
  logic                      tcp_to_tags;
  logic                      pin_to_tags;
  logic                      store_tcp_ready;
  mshr_view_t                mshr_view;
  tags_out_t                 tags_out;
  logic       [   MSHRS-1:0] mshr_reading;

  // WRITE-BACK BUFFER
  wb_view_t                  wb_view;
  logic                      wb_alloc_en;
  wb_alloc_t                 wb_alloc;
  logic                      wb_rec_valid;
  logic       [    WB_W-1:0] wb_rec_slot;
  tcp_ctx_t                  wb_rec_tcp;
  scan_ctx_t                 wb_rec_scan;
  ends_rsp_t                 wb_rec_ends;
  logic                      merge_re;
  logic       [    WB_W-1:0] merge_slot;
  logic                      merge_ready;
  logic       [RECORD_W-1:0] merge_rdata;
  logic       [1:0][31:0]    merge_ends;

  // RECORD STORE
  logic                      cmd_valid;
  cmd_t                      cmd;
  logic       [         2:0] cmd_space;
  logic                      st_dirty_en;
  logic       [ ENTRY_W-1:0] st_dirty_entry;
  logic                      rec_re;
  logic       [  MSHR_W-1:0] rec_ridx;
  logic       [RECORD_W-1:0] rec_rdata;
  logic       [1:0][31:0]    rec_ends;

  // STATUS
  logic                      clear_inval;
  logic                      clear_done;
  logic                      tags_idle;
  logic                      mshr_idle;
  logic                      store_idle;

  // AGING SWEEP
  timeouts_t                 timeouts;
  logic                      sweep_valid;
  logic                      sweep_ready;
  logic       [BUCKET_W-1:0] sweep_bucket;
  logic                      sweep_taken;
  logic                      sweep_refused;
  logic                      sweep_marking;
  logic                      sweep_enable_q;

  // TABLE ERRORS
  logic                      read_error;
  logic                      write_error;
  logic                      table_error_q;
  logic                      clear_error_q;
  logic       [         2:0] error_backlog_q;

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
  assign tcp_to_tags = tcp_wr.valid && store_tcp_ready;
  assign tcp_wr.ready = store_tcp_ready;
  assign pin_to_tags = pin_rel.valid && !tcp_wr.valid;

  // AGING SWEEP
  assign timeouts = '{est: cfg.timeout_est, syn: cfg.timeout_syn, closed: cfg.timeout_closed};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_enable_q <= 1'b0;
    end else begin
      sweep_enable_q <= cfg.enable;
    end
  end

  ndp_flow_sweep u_sweep (
      .clk        (clk),
      .rst_n      (rst_n),
      .interval   (cfg.sweep_interval),
      .bucket_log2(cfg.bucket_log2),
      .pause      (!sweep_enable_q || table_error_q || clear_busy),
      .now        (now),
      .valid      (sweep_valid),
      .ready      (sweep_ready),
      .bucket     (sweep_bucket),
      .marking    (sweep_marking),
      .taken      (sweep_taken),
      .refused    (sweep_refused)
  );

  ndp_flow_tags u_tags (
      .clk           (clk),
      .rst_n         (rst_n),
      .bucket_log2   (cfg.bucket_log2),
      .now           (now),
      .timeouts      (timeouts),
      .new_valid     (hashed_valid),
      .new_ready     (hashed_ready),
      .new_desc      (hashed_desc),
      .new_hash      (hashed_hash),
      .tcp_valid     (tcp_to_tags),
      .tcp_data      (tcp_wr.data),
      .pin_valid     (pin_to_tags),
      .pin_ready     (pin_rel.ready),
      .pin_data      (pin_rel.data),
      .reset_valid   (reset_cmd.valid),
      .reset_ready   (reset_cmd.ready),
      .reset_data    (reset_cmd.data),
      .reentry_valid (reentry.valid),
      .reentry_ready (reentry.ready),
      .reentry_data  (reentry.data),
      .sweep_valid   (sweep_valid),
      .sweep_ready   (sweep_ready),
      .sweep_bucket  (sweep_bucket),
      .sweep_taken   (sweep_taken),
      .sweep_refused (sweep_refused),
      .aged_evt      (aged_evt),
      .sweep_free_valid(sweep_free_valid),
      .sweep_free_entry(sweep_free_entry),
      .from_mshr     (mshr_view),
      .to_mshr       (tags_out),
      .wb            (wb_view),
      .wb_alloc_en   (wb_alloc_en),
      .wb_alloc      (wb_alloc),
      .cmd_valid     (cmd_valid),
      .cmd           (cmd),
      .cmd_space     (cmd_space),
      .st_dirty_en   (st_dirty_en),
      .st_dirty_entry(st_dirty_entry),
      .clear_inval   (clear_inval),
      .idle          (tags_idle),
      .hit_evt       (hit_evt),
      .miss_evt      (miss_evt)
  );

  ndp_flow_mshr u_mshr (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .now         (now),
      .sweep_marking(sweep_marking),
      .from_tags   (tags_out),
      .to_tags     (mshr_view),
      .mshr_reading(mshr_reading),
      .table_error (table_error_q),
      .read_error  (read_error),
      .wb          (wb_view),
      .rec_re      (rec_re),
      .rec_ridx    (rec_ridx),
      .rec_rdata   (rec_rdata),
      .rec_ends    (rec_ends),
      .arvalid     (axi.arvalid),
      .arready     (axi.arready),
      .arid        (axi.arid),
      .araddr      (axi.araddr),
      .arlen       (axi.arlen),
      .arsize      (axi.arsize),
      .arburst     (axi.arburst),
      .rvalid      (axi.rvalid),
      .rid         (axi.rid),
      .rdata       (axi.rdata),
      .rerror      (axi.rresp[1]),
      .rlast       (axi.rlast),
      .rready      (axi.rready),
      .idle        (mshr_idle)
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
      .rec_ends      (rec_ends),
      .merge_re      (merge_re),
      .merge_slot    (merge_slot),
      .merge_ready   (merge_ready),
      .merge_rdata   (merge_rdata),
      .merge_ends    (merge_ends),
      .ends_req_valid(ends_req_valid),
      .ends_req_ready(ends_req_ready),
      .ends_req_entry(ends_req_entry),
      .ends_rsp_valid(ends_rsp_valid),
      .ends_rsp      (ends_rsp),
      .wb_rec_valid  (wb_rec_valid),
      .wb_rec_slot   (wb_rec_slot),
      .wb_rec_tcp    (wb_rec_tcp),
      .wb_rec_scan   (wb_rec_scan),
      .wb_rec_ends   (wb_rec_ends),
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
      .view        (wb_view),
      .hold_en     (tags_out.alloc_merge && !table_error_q),
      .hold_slot   (tags_out.alloc_slot),
      .merge_re    (merge_re),
      .merge_slot  (merge_slot),
      .merge_ready (merge_ready),
      .merge_rdata (merge_rdata),
      .merge_ends  (merge_ends),
      .mshr_reading(mshr_reading),
      .mshr_bucket (mshr_view.bucket),
      .rec_valid   (wb_rec_valid),
      .rec_slot    (wb_rec_slot),
      .rec_tcp     (wb_rec_tcp),
      .rec_scan    (wb_rec_scan),
      .rec_ends    (wb_rec_ends),
      .clear_start (clear_start),
      .unit_idle   (tags_idle && mshr_idle && store_idle),
      .clear_busy  (clear_busy),
      .clear_inval (clear_inval),
      .clear_done  (clear_done),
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
      .berror      (axi.bresp[1]),
      .bready      (axi.bready),
      .write_error (write_error)
  );

  // TABLE ERRORS
  // A read and a write error can arrive together, so events wait in a
  // small backlog and leave one a cycle. A full backlog drops events, which
  // takes errors on nearly every cycle.
  // The error holds until the clear has written its last bucket, because a
  // miss racing the clear could otherwise read a bucket not yet cleared. An
  // error on one of the clear's own writes keeps it set after the clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_error_q   <= 1'b0;
      clear_error_q   <= 1'b0;
      error_backlog_q <= '0;
    end else begin
      if (read_error || write_error) begin
        table_error_q <= 1'b1;
      end else if (clear_done) begin
        table_error_q <= clear_error_q;
      end
      if (clear_inval) begin
        clear_error_q <= 1'b0;
      end else if (clear_busy && (read_error || write_error)) begin
        clear_error_q <= 1'b1;
      end
      if (error_backlog_q != '1) begin
        error_backlog_q <= error_backlog_q + 3'(read_error) + 3'(write_error)
                           - 3'(error_backlog_q != '0);
      end else begin
        error_backlog_q <= error_backlog_q - 3'd1;
      end
    end
  end

  assign table_error     = table_error_q;
  assign table_error_evt = error_backlog_q != '0;

endmodule
