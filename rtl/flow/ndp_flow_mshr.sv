// Miss status holding registers and the DRAM read side.
module ndp_flow_mshr
  import ndp_pkg::*;
  import ndp_flow_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input cfg_t              cfg,
    input logic [TIME_W-1:0] now,
    input logic              sweep_marking,  // a visit taken now belongs to a marking pass

    // SET PIPELINE
    input  tags_out_t              from_tags,
    output mshr_view_t             to_tags,
    output logic       [MSHRS-1:0] mshr_reading, // bucket read in flight

    // TABLE ERRORS
    input  logic table_error,
    output logic read_error,   // error response on a read burst

    // WRITE-BACK BUFFER
    // The MSHRs use the slot fields, not the free-slot view.
    /* verilator lint_off UNUSEDSIGNAL */
    input wb_view_t wb,
    /* verilator lint_on UNUSEDSIGNAL */

    // FILLED RECORDS
    input  logic                rec_re,
    input  logic [  MSHR_W-1:0] rec_ridx,
    output logic [RECORD_W-1:0] rec_rdata,
    output logic [1:0][31:0]    rec_ends,

    // DRAM READS
    output logic                  arvalid,
    input  logic                  arready,
    output logic [  AXI_ID_W-1:0] arid,
    output logic [AXI_ADDR_W-1:0] araddr,
    output logic [           7:0] arlen,
    output logic [           2:0] arsize,
    output logic [           1:0] arburst,
    input  logic                  rvalid,
    input  logic [  AXI_ID_W-1:0] rid,
    input  logic [    DATA_W-1:0] rdata,
    input  logic                  rerror,   // SLVERR or DECERR
    input  logic                  rlast,
    output logic                  rready,

    output logic idle
);

  // Only the table bases, the miss policies and the timeouts are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t unused_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_cfg = cfg;

  timeouts_t timeouts;
  assign timeouts = '{est: cfg.timeout_est, syn: cfg.timeout_syn, closed: cfg.timeout_closed};

  localparam int COUNT_W = PARK_W + 1;
  localparam int SUM_LSB = 6;              // read addresses below are the base's own
  localparam int SUM_MSB = BUCKET_W + 8;   // highest bit that a record offset reaches

  // PER MSHR
  logic        [     MSHRS-1:0] mshr_valid;
  logic        [     MSHRS-1:0] mshr_walk;
  logic        [     MSHRS-1:0] mshr_record;
  logic        [     MSHRS-1:0] mshr_ends;
  logic        [     MSHRS-1:0] mshr_installing;
  logic        [     MSHRS-1:0] mshr_failed;
  logic        [     MSHRS-1:0] ar_bucket;
  logic        [     MSHRS-1:0] ar_ends;
  logic        [           2:0] end_lane         [MSHRS];
  logic        [  BUCKET_W-1:0] bucket_q         [MSHRS];
  logic        [           1:0] cand_q           [MSHRS];
  logic        [      WAYS-1:0] cached_q         [MSHRS];
  logic        [      WAYS-1:0] tried_q          [MSHRS];
  logic                         head_syn_q       [MSHRS];
  logic        [REST_KEY_W-1:0] key_rest_q       [MSHRS];
  install_t                     install_q        [MSHRS];
  logic        [    PARK_W-1:0] head_q           [MSHRS];
  logic        [    PARK_W-1:0] tail_q           [MSHRS];
  logic        [   COUNT_W-1:0] count_q          [MSHRS];
  logic        [    PARK_W-1:0] next_tail_q      [MSHRS];
  logic        [   COUNT_W-1:0] next_count_q     [MSHRS];
  logic                         forced_q         [MSHRS];
  logic                         fresh_q          [MSHRS];
  logic                         pinned_q         [MSHRS];
  lk_status_e                   fstatus_q        [MSHRS];
  reason_e                      freason_q        [MSHRS];

  // TABLE VIEW
  logic                         mshr_free_valid;
  logic        [    MSHR_W-1:0] mshr_free_idx;
  logic                         replay_valid;
  replay_t                      replay_req;
  logic                         install_valid;

  // GRANTED FIELDS
  logic        [  BUCKET_W-1:0] walk_bucket;
  logic        [    PARK_W-1:0] walk_head;
  logic                         walk_forced;
  logic                         walk_fresh;
  logic                         walk_pinned;
  logic        [$bits(lk_status_e)-1:0] walk_status;
  logic        [$bits(reason_e)-1:0] walk_reason;
  install_t                     inst_fields;

  // PARK STORE AND OVERFLOW LIST
  logic        [    PARK_W-1:0] walk_next;
  logic                         ovf_busy;
  logic                         ovf_walk;
  logic                         ovf_want;
  logic                         ovf_ready;
  logic        [    PARK_W-1:0] ovf_head;
  logic        [  BUCKET_W-1:0] ovf_bucket;

  // ARBITERS
  logic        [     MSHRS-1:0] walk_req;
  logic        [     MSHRS-1:0] walk_mask;
  logic        [     MSHRS-1:0] walk_after;
  logic        [     MSHRS-1:0] walk_gnt;
  logic        [    MSHR_W-1:0] walk_idx;
  logic        [     MSHRS-1:0] inst_req;
  logic        [     MSHRS-1:0] inst_mask;
  logic        [     MSHRS-1:0] inst_after;
  logic        [     MSHRS-1:0] inst_gnt;
  logic        [    MSHR_W-1:0] inst_idx;
  logic        [     MSHRS-1:0] res_req;
  logic        [     MSHRS-1:0] res_mask;
  logic        [     MSHRS-1:0] res_after;
  logic        [     MSHRS-1:0] res_gnt;
  logic        [    MSHR_W-1:0] res_idx;
  logic                         res_start;
  logic        [     MSHRS-1:0] ar_req;
  logic        [     MSHRS-1:0] ar_gnt;
  logic                         ar_load;
  logic        [AXI_ADDR_W-1:0] ar_addr;
  logic                         ar_is_bucket;
  logic                         ar_is_ends;
  logic        [AXI_ADDR_W-1:0] ar_base      [MSHRS];
  logic        [AXI_ADDR_W-1:0] ar_offset    [MSHRS];
  logic        [ SUM_MSB+1:SUM_LSB] ar_sum   [MSHRS];  // with its carry
  logic        [ SUM_MSB+1:SUM_LSB] ar_low;
  logic        [AXI_ADDR_W-1:0] end_base;
  logic        [AXI_ADDR_W-1:SUM_MSB+1] ar_high;
  logic        [   SUM_LSB-1:0] ar_base_low;
  logic        [AXI_ADDR_W-1:SUM_MSB+1] bucket_high_next;
  logic        [AXI_ADDR_W-1:SUM_MSB+1] record_high_next;
  logic        [AXI_ADDR_W-1:SUM_MSB+1] end_high_next;
  logic        [AXI_ADDR_W-1:SUM_MSB+1] ar_high_next;

  // RESOLVER
  logic                         res2_valid;
  logic        [    MSHR_W-1:0] res2_idx;
  logic                         res_pickup;
  logic                         res_found;
  logic                         res_alloc;
  logic                         res_full;
  logic        [           1:0] res_way;
  flow_state_e                  res_way_state;
  logic        [    TIME_W-1:0] res_way_last;
  logic                         res_way_mark;
  logic        [      WAYS-1:0] res_aged;
  logic        [      WAYS-1:0] res_live;
  logic        [ WAYS-1:0][7:0] res_low;

  // READ CHANNEL
  logic                         copy_we;
  logic                         copy_beat;
  logic        [    MSHR_W-1:0] copy_idx;
  logic        [    DATA_W-1:0] copy_wdata;
  logic                         done_valid;
  logic        [    MSHR_W-1:0] done_idx;
  logic                         done_error;
  logic                         done_match;
  logic                         done_table;

  // KEYS
  logic                         key_we;
  logic        [    MSHR_W-1:0] key_waddr;
  flow_key_t                    key_wdata;

  // MSHRS
  for (genvar m = 0; m < MSHRS; m++) begin : g_mshr
    ndp_flow_mshr_entry #(
        .INDEX(m)
    ) u_entry (
        .clk           (clk),
        .rst_n         (rst_n),
        .fail_closed   (cfg.fail_closed),
        .now           (now),
        .sweep_marking (sweep_marking),
        .from_tags     (from_tags),
        .wb            (wb),
        .table_error   (table_error),
        .ovf_walk      (ovf_walk),
        .walk_grant    (walk_gnt[m]),
        .walk_next     (walk_next),
        .inst_grant    (inst_gnt[m]),
        .ar_load       (ar_load),
        .ar_grant      (ar_gnt[m]),
        .res_grant     (res_gnt[m]),
        .done_valid    (done_valid),
        .done_idx      (done_idx),
        .done_error    (done_error),
        .done_match    (done_match),
        .done_table    (done_table),
        .res_valid     (res2_valid),
        .res_done_idx  (res2_idx),
        .res_found     (res_found),
        .res_alloc     (res_alloc),
        .res_full      (res_full),
        .res_pickup    (res_pickup),
        .res_way       (res_way),
        .res_way_state (res_way_state),
        .res_way_last  (res_way_last),
        .res_way_mark  (res_way_mark),
        .res_aged      (res_aged),
        .res_live      (res_live),
        .res_low       (res_low),
        .busy          (mshr_valid[m]),
        .walk          (mshr_walk[m]),
        .reading_bucket(mshr_reading[m]),
        .reading_record(mshr_record[m]),
        .reading_ends  (mshr_ends[m]),
        .installing    (mshr_installing[m]),
        .walk_req      (walk_req[m]),
        .inst_req      (inst_req[m]),
        .res_req       (res_req[m]),
        .ar_req        (ar_req[m]),
        .ar_bucket     (ar_bucket[m]),
        .ar_ends       (ar_ends[m]),
        .failed        (mshr_failed[m]),
        .bucket        (bucket_q[m]),
        .cand          (cand_q[m]),
        .cached        (cached_q[m]),
        .tried         (tried_q[m]),
        .head_syn      (head_syn_q[m]),
        .key_rest      (key_rest_q[m]),
        .install       (install_q[m]),
        .head          (head_q[m]),
        .tail          (tail_q[m]),
        .count         (count_q[m]),
        .next_tail     (next_tail_q[m]),
        .next_count    (next_count_q[m]),
        .forced        (forced_q[m]),
        .fresh         (fresh_q[m]),
        .pinned        (pinned_q[m]),
        .fstatus       (fstatus_q[m]),
        .freason       (freason_q[m])
    );
  end

  // the flow's 8 bytes in its beat of the end table
  for (genvar m = 0; m < MSHRS; m++) begin : g_lane
    assign end_lane[m] = {bucket_q[m][0], cand_q[m]};
  end

  // TABLE VIEW
  always_comb begin
    mshr_free_valid = 1'b0;
    mshr_free_idx   = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (!mshr_valid[m]) begin
        mshr_free_valid = 1'b1;
        mshr_free_idx   = MSHR_W'(m);
      end
    end
  end

  assign idle = !(|mshr_valid) && !ovf_busy;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      to_tags.bucket[m] = bucket_q[m];
    end
  end

  assign to_tags.valid         = mshr_valid;
  assign to_tags.walk          = mshr_walk;
  assign to_tags.free_valid    = mshr_free_valid;
  assign to_tags.free_idx      = mshr_free_idx;
  assign to_tags.ovf_busy      = ovf_busy;
  assign to_tags.ovf_walk      = ovf_walk;
  assign to_tags.replay_valid  = replay_valid;
  assign to_tags.replay_req    = replay_req;
  assign to_tags.install_valid = install_valid;

  // ARBITERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_mask <= '1;
      inst_mask <= '1;
      res_mask  <= '1;
    end else begin
      if (from_tags.replay_grant && !ovf_walk && |walk_req) begin
        walk_mask <= walk_after;
      end
      if (from_tags.install_grant && |inst_req) begin
        inst_mask <= inst_after;
      end
      if (res_start) begin
        res_mask <= res_after;
      end
    end
  end

  assign {walk_after, walk_gnt} = rr_pick(walk_req, walk_mask);
  assign {inst_after, inst_gnt} = rr_pick(inst_req, inst_mask);
  assign {res_after, res_gnt}   = rr_pick(res_req, res_mask);
  assign walk_idx  = MSHR_W'(onehot_index(64'(walk_gnt)));
  assign inst_idx  = MSHR_W'(onehot_index(64'(inst_gnt)));
  assign res_idx   = MSHR_W'(onehot_index(64'(res_gnt)));
  assign res_start = |res_req;

  // GRANTED FIELDS
  // The granted MSHR's fields are selected by the one-hot grants, which come
  // a few gates ahead of their encoded index.
  always_comb begin
    walk_bucket = '0;
    walk_head   = '0;
    walk_forced = 1'b0;
    walk_fresh  = 1'b0;
    walk_pinned = 1'b0;
    walk_status = '0;
    walk_reason = '0;
    inst_fields = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (walk_gnt[m]) begin
        walk_bucket |= bucket_q[m];
        walk_head   |= head_q[m];
        walk_forced |= forced_q[m];
        walk_fresh  |= fresh_q[m];
        walk_pinned |= pinned_q[m];
        walk_status |= fstatus_q[m];
        walk_reason |= freason_q[m];
      end
      if (inst_gnt[m]) begin
        inst_fields |= install_q[m];
      end
    end
  end

  // The overflow list replays alone: no MSHR walks or installs meanwhile.
  always_comb begin
    replay_valid      = |walk_req;
    replay_req        = '0;
    replay_req.mshr   = walk_idx;
    replay_req.bucket = walk_bucket;
    replay_req.slot   = walk_head;
    replay_req.forced = walk_forced;
    replay_req.fresh  = walk_fresh;
    replay_req.pinned = walk_pinned;
    replay_req.status = lk_status_e'(walk_status);
    replay_req.reason = reason_e'(walk_reason);
    if (ovf_walk) begin
      replay_valid        = ovf_ready;
      replay_req          = '0;
      replay_req.bucket   = ovf_bucket;
      replay_req.slot     = ovf_head;
      replay_req.overflow = 1'b1;
    end
  end

  assign install_valid = |inst_req && !ovf_walk && !ovf_want;
  assign to_tags.install_req = inst_fields;

  // PARKED DESCRIPTORS
  ndp_flow_park u_park (
      .clk             (clk),
      .rst_n           (rst_n),
      .from_tags       (from_tags),
      .walk_join       (count_q[from_tags.park_mshr] != '0 && !from_tags.alloc_en),
      .walk_join_tail  (tail_q[from_tags.park_mshr]),
      .walk_repark     (next_count_q[from_tags.replay_mshr] != '0),
      .walk_repark_tail(next_tail_q[from_tags.replay_mshr]),
      .walk_head       (walk_head),
      .walk_next       (walk_next),
      .mshr_free       (mshr_free_valid),
      .mshr_busy       (|mshr_walk || |mshr_installing),
      .free_valid      (to_tags.park_free_valid),
      .free_slot       (to_tags.park_free_slot),
      .replay_desc     (to_tags.replay_desc),
      .ovf_busy        (ovf_busy),
      .ovf_walk        (ovf_walk),
      .ovf_want        (ovf_want),
      .ovf_ready       (ovf_ready),
      .ovf_head        (ovf_head),
      .ovf_bucket      (ovf_bucket)
  );

  // RESOLUTION KEYS, one copy for the resolver and one for installs
  always_comb begin
    key_we    = 1'b0;
    key_waddr = from_tags.park_mshr;
    key_wdata = from_tags.park_desc.key;
    if (from_tags.alloc_en) begin
      key_we = 1'b1;
    end else if (from_tags.replay_repark && !from_tags.replay_ovf &&
                 next_count_q[from_tags.replay_mshr] == '0) begin
      key_we    = 1'b1;
      key_waddr = from_tags.replay_mshr;
      key_wdata = from_tags.replay_key;
    end
  end

  ndp_ram_1r1w #(
      .WIDTH(KEY_W),
      .DEPTH(MSHRS)
  ) u_inst_key_ram (
      .clk  (clk),
      .we   (key_we),
      .waddr(key_waddr),
      .wdata(key_wdata),
      .re   (from_tags.install_grant),
      .raddr(inst_idx),
      .rdata(to_tags.install_key)
  );

  // RESOLVER
  ndp_flow_resolve u_resolve (
      .clk        (clk),
      .rst_n      (rst_n),
      .midstream  (cfg.midstream),
      .now        (now),
      .timeouts   (timeouts),
      .start      (res_start),
      .start_grant(res_gnt),
      .start_idx  (res_idx),
      .copy_we    (copy_we),
      .copy_beat  (copy_beat),
      .copy_idx   (copy_idx),
      .copy_wdata (copy_wdata),
      .key_we     (key_we),
      .key_waddr  (key_waddr),
      .key_wdata  (key_wdata[TAG_KEY_W-1:0]),
      .done_cached(cached_q[res2_idx]),
      .done_tried (tried_q[res2_idx]),
      .done_syn   (head_syn_q[res2_idx]),
      .done_valid (res2_valid),
      .done_idx   (res2_idx),
      .found      (res_found),
      .alloc      (res_alloc),
      .full       (res_full),
      .pickup     (res_pickup),
      .way        (res_way),
      .way_state  (res_way_state),
      .way_last   (res_way_last),
      .way_mark   (res_way_mark),
      .aged       (res_aged),
      .live       (res_live),
      .low        (res_low)
  );

  // DRAM READS
  // The address is formed ahead of the read channel's register. Every MSHR
  // sums the bits that its offset reaches ahead of the grant, which selects
  // the sum and takes its carry into the upper bits of the base.
  assign end_base = {cfg.end_base[AXI_ADDR_W-1:6], 6'd0};

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      if (ar_bucket[m]) begin
        ar_base[m]   = cfg.bucket_base;
        ar_offset[m] = AXI_ADDR_W'(bucket_q[m]) << 7;
      end else if (ar_ends[m]) begin
        ar_base[m]   = end_base;
        ar_offset[m] = AXI_ADDR_W'(bucket_q[m][BUCKET_W-1:1]) << 6;
      end else begin
        ar_base[m]   = cfg.record_base;
        ar_offset[m] = AXI_ADDR_W'({bucket_q[m], cand_q[m]}) << 7;
      end
      ar_sum[m] = {1'b0, ar_base[m][SUM_MSB:SUM_LSB]} + {1'b0, ar_offset[m][SUM_MSB:SUM_LSB]};
    end
  end

  assign bucket_high_next = cfg.bucket_base[AXI_ADDR_W-1:SUM_MSB+1] + 1'b1;
  assign record_high_next = cfg.record_base[AXI_ADDR_W-1:SUM_MSB+1] + 1'b1;
  assign end_high_next    = end_base[AXI_ADDR_W-1:SUM_MSB+1] + 1'b1;

  always_comb begin
    ar_is_bucket = 1'b0;
    ar_is_ends   = 1'b0;
    ar_low       = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (ar_gnt[m]) begin
        ar_is_bucket |= ar_bucket[m];
        ar_is_ends   |= ar_ends[m];
        ar_low       |= ar_sum[m];
      end
    end
    if (ar_is_bucket) begin
      ar_high      = cfg.bucket_base[AXI_ADDR_W-1:SUM_MSB+1];
      ar_high_next = bucket_high_next;
      ar_base_low  = cfg.bucket_base[SUM_LSB-1:0];
    end else if (ar_is_ends) begin
      ar_high      = end_base[AXI_ADDR_W-1:SUM_MSB+1];
      ar_high_next = end_high_next;
      ar_base_low  = end_base[SUM_LSB-1:0];
    end else begin
      ar_high      = cfg.record_base[AXI_ADDR_W-1:SUM_MSB+1];
      ar_high_next = record_high_next;
      ar_base_low  = cfg.record_base[SUM_LSB-1:0];
    end
    ar_addr = {ar_low[SUM_MSB+1] ? ar_high_next : ar_high, ar_low[SUM_MSB:SUM_LSB], ar_base_low};
  end

  ndp_flow_read u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .ar_req        (ar_req),
      .ar_load       (ar_load),
      .ar_grant      (ar_gnt),
      .ar_addr       (ar_addr),
      .ar_single     (ar_is_ends),
      .reading_bucket(mshr_reading),
      .reading_record(mshr_record),
      .reading_ends  (mshr_ends),
      .key_rest      (key_rest_q),
      .end_lane      (end_lane),
      .copy_we       (copy_we),
      .copy_beat     (copy_beat),
      .copy_idx      (copy_idx),
      .copy_wdata    (copy_wdata),
      .done_valid    (done_valid),
      .done_idx      (done_idx),
      .done_error    (done_error),
      .done_match    (done_match),
      .done_table    (done_table),
      .read_error    (read_error),
      .rec_re        (rec_re),
      .rec_ridx      (rec_ridx),
      .rec_rdata     (rec_rdata),
      .rec_ends      (rec_ends),
      .arvalid       (arvalid),
      .arready       (arready),
      .arid          (arid),
      .araddr        (araddr),
      .arlen         (arlen),
      .arsize        (arsize),
      .arburst       (arburst),
      .rvalid        (rvalid),
      .rid           (rid),
      .rdata         (rdata),
      .rerror        (rerror),
      .rlast         (rlast),
      .rready        (rready)
  );

endmodule
