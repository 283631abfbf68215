// Miss status holding registers and the DRAM read side.
module ndp_flow_mshr
  import ndp_pkg::*;
  import ndp_flow_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input cfg_t              cfg,
    input logic [TIME_W-1:0] now,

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
  localparam int REST_LSB = $bits(scan_ctx_t) + $bits(tcp_ctx_t);

  typedef enum logic [3:0] {
    M_IDLE,
    M_WAIT_WB,
    M_AR_BUCKET,
    M_R_BUCKET,
    M_RESOLVE,
    M_RESOLVING,
    M_AR_RECORD,
    M_R_RECORD,
    M_INSTALL,
    M_INSTALLING,
    M_WAIT_VICTIM,
    M_WALK,
    M_SWEEP
  } mshr_state_e;

  // PER MSHR
  mshr_state_e                  state_q          [MSHRS];
  logic        [  BUCKET_W-1:0] bucket_q         [MSHRS];
  logic        [      WAYS-1:0] cached_q         [MSHRS];
  logic        [      WAYS-1:0] tried_q          [MSHRS];
  logic                         stale_q          [MSHRS];
  logic                         head_syn_q       [MSHRS];
  logic        [REST_KEY_W-1:0] key_rest_q       [MSHRS];
  logic        [           1:0] cand_q           [MSHRS];
  install_t                     install_q        [MSHRS];
  logic                         forced_q         [MSHRS];
  logic        [      WAYS-1:0] sweep_left_q     [MSHRS];
  logic        [      WAYS-1:0] sweep_cached_q   [MSHRS];
  logic                         rerr_q           [MSHRS];
  logic                         fresh_q          [MSHRS];
  logic                         pinned_q         [MSHRS];
  lk_status_e                   fstatus_q        [MSHRS];
  reason_e                      freason_q        [MSHRS];
  logic        [    PARK_W-1:0] head_q           [MSHRS];
  logic        [    PARK_W-1:0] tail_q           [MSHRS];
  logic        [   COUNT_W-1:0] count_q          [MSHRS];
  logic        [    PARK_W-1:0] next_head_q      [MSHRS];
  logic        [    PARK_W-1:0] next_tail_q      [MSHRS];
  logic        [   COUNT_W-1:0] next_count_q     [MSHRS];
  logic        [           1:0] inflight_q       [MSHRS];

  // AGING VISITS AND TABLE ERRORS
  logic        [     MSHRS-1:0] sweep_q;
  logic        [     MSHRS-1:0] failed_q;

  // TABLE VIEW
  logic        [     MSHRS-1:0] mshr_valid;
  logic        [     MSHRS-1:0] mshr_walk;
  logic                         mshr_free_valid;
  logic        [    MSHR_W-1:0] mshr_free_idx;
  logic                         replay_valid;
  replay_t                      replay_req;
  logic                         install_valid;

  // PARK STORE AND OVERFLOW LIST
  logic        [    PARK_W-1:0] walk_next;
  logic                         ovf_busy;
  logic                         ovf_walk;
  logic                         ovf_want;
  logic                         ovf_ready;
  logic        [    PARK_W-1:0] ovf_head;
  logic        [  BUCKET_W-1:0] ovf_bucket;
  logic                         ovf_installing;

  // ARBITERS
  logic        [     MSHRS-1:0] walk_req;
  logic        [     MSHRS-1:0] walk_gnt;
  logic        [    MSHR_W-1:0] walk_idx;
  logic        [     MSHRS-1:0] inst_req;
  logic        [     MSHRS-1:0] inst_gnt;
  logic        [    MSHR_W-1:0] inst_idx;
  logic        [     MSHRS-1:0] res_req;
  logic        [     MSHRS-1:0] res_gnt;
  logic        [    MSHR_W-1:0] res_idx;
  logic                         res_start;
  logic        [     MSHRS-1:0] ar_req;
  logic        [     MSHRS-1:0] ar_gnt;
  logic        [    MSHR_W-1:0] ar_idx;
  logic                         ar_load;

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

  // READ RESPONSE, DECODE AND DECODED LAST BEAT
  logic                         resp_valid_q;
  logic        [    MSHR_W-1:0] resp_idx_q;
  logic                         resp_last_q;
  logic                         resp_error_q;
  logic        [    DATA_W-1:0] resp_data_q;
  logic                         resp_bucket;
  logic                         resp_record;
  logic                         resp_burst_error;
  logic                         resp_rest_match;
  logic                         done_valid_q;
  logic        [    MSHR_W-1:0] done_idx_q;
  logic                         done_error_q;
  logic                         done_match_q;

  // KEYS, WRITE-BACK HITS AND SWEEP
  logic                         key_we;
  logic        [    MSHR_W-1:0] key_waddr;
  flow_key_t                    key_wdata;
  logic                         wb_hit           [MSHRS];
  logic        [           1:0] sweep_next       [MSHRS];
  logic        [      WAYS-1:0] res_aged;
  logic        [     MSHRS-1:0] evict_stale;

  // TABLE VIEW
  always_comb begin
    mshr_free_valid = 1'b0;
    mshr_free_idx   = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      mshr_valid[m] = state_q[m] != M_IDLE;
      mshr_walk[m] = state_q[m] == M_WALK;
      mshr_reading[m] = state_q[m] == M_R_BUCKET;
      if (state_q[m] == M_IDLE) begin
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

  // DIRTY EVICTIONS OF A BUCKET
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      evict_stale[m] = from_tags.evict_en && from_tags.evict_dirty && from_tags.evict_bucket == bucket_q[m];
    end
  end

  // WRITES IN FLIGHT TO A BUCKET
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      wb_hit[m] = 1'b0;
      for (int s = 0; s < WB_SLOTS; s++) begin
        if (wb.pending[s] && wb.bucket[s] == bucket_q[m]) begin
          wb_hit[m] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      sweep_next[m] = first_way(sweep_left_q[m]);
    end
  end

  // REQUESTS
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      walk_req[m] = state_q[m] == M_WALK && count_q[m] != '0;
      inst_req[m] = state_q[m] == M_INSTALL;
      res_req[m]  = state_q[m] == M_RESOLVE;
      ar_req[m]   = (state_q[m] == M_AR_BUCKET && !wb_hit[m]) || state_q[m] == M_AR_RECORD;
    end
  end

  ndp_rr_arb #(
      .N(MSHRS)
  ) u_walk_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (walk_req),
      .advance(from_tags.replay_grant && !ovf_walk),
      .grant  (walk_gnt)
  );

  ndp_rr_arb #(
      .N(MSHRS)
  ) u_inst_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (inst_req),
      .advance(from_tags.install_grant),
      .grant  (inst_gnt)
  );

  ndp_rr_arb #(
      .N(MSHRS)
  ) u_res_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (res_req),
      .advance(res_start),
      .grant  (res_gnt)
  );

  ndp_rr_arb #(
      .N(MSHRS)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ar_req),
      .advance(ar_load),
      .grant  (ar_gnt)
  );

  assign walk_idx  = MSHR_W'(onehot_index(64'(walk_gnt)));
  assign inst_idx  = MSHR_W'(onehot_index(64'(inst_gnt)));
  assign res_idx   = MSHR_W'(onehot_index(64'(res_gnt)));
  assign ar_idx    = MSHR_W'(onehot_index(64'(ar_gnt)));
  assign res_start = |res_req;

  // The overflow list replays alone: no MSHR walks or installs meanwhile.
  always_comb begin
    replay_valid      = |walk_req;
    replay_req        = '0;
    replay_req.mshr   = walk_idx;
    replay_req.bucket = bucket_q[walk_idx];
    replay_req.slot   = head_q[walk_idx];
    replay_req.forced = forced_q[walk_idx];
    replay_req.fresh  = fresh_q[walk_idx];
    replay_req.pinned = pinned_q[walk_idx];
    replay_req.status = fstatus_q[walk_idx];
    replay_req.reason = freason_q[walk_idx];
    if (ovf_walk) begin
      replay_valid        = ovf_ready;
      replay_req          = '0;
      replay_req.bucket   = ovf_bucket;
      replay_req.slot     = ovf_head;
      replay_req.overflow = 1'b1;
    end
  end

  assign install_valid = |inst_req && !ovf_walk && !ovf_want;
  assign to_tags.install_req = install_q[inst_idx];

  // PARKED DESCRIPTORS
  always_comb begin
    ovf_installing = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (state_q[m] == M_INSTALLING) begin
        ovf_installing = 1'b1;
      end
    end
  end

  ndp_flow_park u_park (
      .clk             (clk),
      .rst_n           (rst_n),
      .from_tags       (from_tags),
      .walk_join       (count_q[from_tags.park_mshr] != '0 && !from_tags.alloc_en),
      .walk_join_tail  (tail_q[from_tags.park_mshr]),
      .walk_repark     (next_count_q[from_tags.replay_mshr] != '0),
      .walk_repark_tail(next_tail_q[from_tags.replay_mshr]),
      .walk_head       (head_q[walk_idx]),
      .walk_next       (walk_next),
      .mshr_free       (mshr_free_valid),
      .mshr_busy       (|mshr_walk || ovf_installing),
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
    end else if (from_tags.replay_repark && !from_tags.replay_ovf && next_count_q[from_tags.replay_mshr] == '0) begin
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

  // BUCKET COPIES AND FILLED RECORDS
  // Read IDs carry the MSHR index in their low bits, and the rest is fixed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_ID_W-1:0] unused_rid;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_rid = rid;
  // The response is registered, then decoded against the state of the
  // registered MSHR index, and only the decoded last beat updates the MSHR.
  // Bursts are two beats, so rlast tells the beat.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= rvalid && rready;
      done_valid_q <= resp_valid_q && resp_last_q;
    end
  end

  always_ff @(posedge clk) begin
    resp_idx_q   <= rid[MSHR_W-1:0];
    resp_last_q  <= rlast;
    resp_error_q <= rerror;
    resp_data_q  <= rdata;
    done_idx_q   <= resp_idx_q;
    done_error_q <= resp_burst_error;
    done_match_q <= resp_rest_match;
    if (resp_valid_q && !resp_last_q) begin
      rerr_q[resp_idx_q] <= resp_error_q;
    end
  end

  assign resp_bucket      = resp_valid_q && state_q[resp_idx_q] == M_R_BUCKET;
  assign resp_record      = resp_valid_q && state_q[resp_idx_q] == M_R_RECORD;
  assign resp_burst_error = resp_error_q || rerr_q[resp_idx_q];
  assign resp_rest_match  = resp_data_q[REST_LSB-DATA_W+:REST_KEY_W] == key_rest_q[resp_idx_q];
  assign read_error       = done_valid_q && done_error_q;

  always_ff @(posedge clk) begin
    rready <= rst_n;
  end

  ndp_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(MSHRS)
  ) u_rec0_ram (
      .clk  (clk),
      .we   (resp_record && !resp_last_q),
      .waddr(resp_idx_q),
      .wdata(resp_data_q),
      .re   (rec_re),
      .raddr(rec_ridx),
      .rdata(rec_rdata[DATA_W-1:0])
  );

  ndp_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(MSHRS)
  ) u_rec1_ram (
      .clk  (clk),
      .we   (resp_record && resp_last_q),
      .waddr(resp_idx_q),
      .wdata(resp_data_q),
      .re   (rec_re),
      .raddr(rec_ridx),
      .rdata(rec_rdata[RECORD_W-1:DATA_W])
  );

  // RESOLVER
  ndp_flow_resolve u_resolve (
      .clk        (clk),
      .rst_n      (rst_n),
      .midstream  (cfg.midstream),
      .now        (now),
      .timeouts   (timeouts),
      .start      (res_start),
      .start_idx  (res_idx),
      .copy_we    (resp_bucket),
      .copy_beat  (resp_last_q),
      .copy_idx   (resp_idx_q),
      .copy_wdata (resp_data_q),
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
      .aged       (res_aged)
  );

  // DRAM READ ADDRESS
  assign ar_load = |ar_req && (!arvalid || arready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else if (!arvalid || arready) begin
      arvalid <= |ar_req;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      arid <= {1'b0, (AXI_ID_W - 1)'(ar_idx)};
      if (state_q[ar_idx] == M_AR_BUCKET) begin
        araddr <= cfg.bucket_base + (AXI_ADDR_W'(bucket_q[ar_idx]) << 7);
      end else begin
        araddr <= cfg.record_base + (AXI_ADDR_W'({bucket_q[ar_idx], cand_q[ar_idx]}) << 7);
      end
    end
  end

  assign arlen   = 8'd1;
  assign arsize  = 3'd6;
  assign arburst = 2'b01;

  // MSHR STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < MSHRS; m++) begin
        state_q[m]      <= M_IDLE;
        count_q[m]      <= '0;
        next_count_q[m] <= '0;
        inflight_q[m]   <= '0;
        stale_q[m]      <= 1'b0;
        forced_q[m]     <= 1'b0;
        failed_q[m]     <= 1'b0;
        sweep_q[m]      <= 1'b0;
        fresh_q[m]      <= 1'b0;
        pinned_q[m]     <= 1'b0;
        cached_q[m]     <= '0;
        tried_q[m]      <= '0;
      end
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        mshr_state_e               st;
        logic        [COUNT_W-1:0] cnt;
        logic        [COUNT_W-1:0] ncnt;
        logic        [        1:0] fly;
        logic                      popped;
        logic                      returned;
        logic                      fail;
        fail = 1'b0;
        st = state_q[m];
        cnt = count_q[m];
        ncnt = next_count_q[m];
        fly = inflight_q[m];
        popped = from_tags.replay_grant && !ovf_walk && walk_idx == MSHR_W'(m);
        returned = from_tags.replay_done && !from_tags.replay_ovf && from_tags.replay_mshr == MSHR_W'(m);

        // allocation and parking
        if (from_tags.alloc_en && from_tags.park_mshr == MSHR_W'(m)) begin
          st = M_WAIT_WB;
          bucket_q[m] <= from_tags.alloc_bucket;
          cached_q[m] <= from_tags.alloc_cached;
          tried_q[m]  <= '0;
          stale_q[m]  <= 1'b0;
          forced_q[m] <= 1'b0;
          failed_q[m] <= 1'b0;
          sweep_q[m]  <= from_tags.alloc_sweep;
          fresh_q[m]  <= 1'b0;
          head_q[m]   <= from_tags.park_slot;
          cnt  = '0;
          ncnt = '0;
          head_syn_q[m] <= from_tags.park_desc.flags[TCP_SYN] && !from_tags.park_desc.flags[TCP_ACK];
          key_rest_q[m] <= from_tags.park_desc.key[KEY_W-1:TAG_KEY_W];

          // The record of a flow still in the write-back buffer is taken
          // from there. The bucket is read for the next resolution only.
          if (from_tags.alloc_merge && !table_error) begin
            st = M_INSTALL;
            stale_q[m] <= 1'b1;
            install_q[m].mshr <= MSHR_W'(m);
            install_q[m].bucket <= from_tags.alloc_bucket;
            install_q[m].dway <= wb.dway[from_tags.alloc_slot];
            install_q[m].state <= wb.tag[from_tags.alloc_slot].state;
            install_q[m].last_seen <= wb.tag[from_tags.alloc_slot].last_seen;
            install_q[m].kind <= FILL_MERGE;
            install_q[m].wb_slot <= from_tags.alloc_slot;
            install_q[m].sweep <= 1'b0;
          end
        end
        if (from_tags.park_en && !from_tags.park_ovf && from_tags.park_mshr == MSHR_W'(m)) begin
          if (cnt == '0) begin
            head_q[m] <= from_tags.park_slot;
          end
          tail_q[m] <= from_tags.park_slot;
          cnt = cnt + COUNT_W'(1);
        end

        // evictions of this bucket's ways
        if (from_tags.evict_en && st != M_IDLE && from_tags.evict_bucket == bucket_q[m]) begin
          cached_q[m][from_tags.evict_dway] <= 1'b0;
          if (from_tags.evict_dirty) begin
            stale_q[m] <= 1'b1;
          end
        end

        case (st)
          M_WAIT_WB: begin
            if (table_error) begin
              fail = 1'b1;
            end else if (!wb_hit[m]) begin
              st = M_AR_BUCKET;
            end
          end
          M_AR_BUCKET: begin
            if (ar_load && ar_idx == MSHR_W'(m)) begin
              st = M_R_BUCKET;
              stale_q[m] <= evict_stale[m];
            end
          end
          M_R_BUCKET: begin
            if (done_valid_q && done_idx_q == MSHR_W'(m)) begin
              if (done_error_q || table_error) begin
                fail = 1'b1;
              end else begin
                st = (stale_q[m] || evict_stale[m]) ? M_WAIT_WB : M_RESOLVE;
              end
            end
          end
          // The table error is kept out of the resolver requests for timing.
          // A resolution started in the cycle of an error finds this MSHR in
          // the walk and is dropped.
          M_RESOLVE: begin
            if (table_error) begin
              fail = 1'b1;
            end else if (res_start && res_idx == MSHR_W'(m)) begin
              st = M_RESOLVING;
            end
          end
          M_RESOLVING: begin
            // A dirty eviction of this bucket since the read leaves a way in
            // the copy older than DRAM, so the bucket is read again.
            if (res2_valid && res2_idx == MSHR_W'(m) && table_error) begin
              fail = 1'b1;
            end else if (res2_valid && res2_idx == MSHR_W'(m) && (stale_q[m] || evict_stale[m])) begin
              st = M_WAIT_WB;
            end else if (res2_valid && res2_idx == MSHR_W'(m) && sweep_q[m]) begin
              st = M_SWEEP;
              sweep_left_q[m]   <= res_aged | cached_q[m];
              sweep_cached_q[m] <= cached_q[m];
            end else if (res2_valid && res2_idx == MSHR_W'(m)) begin
              install_q[m].sweep <= 1'b0;
              cand_q[m] <= res_way;
              install_q[m].mshr <= MSHR_W'(m);
              install_q[m].bucket <= bucket_q[m];
              install_q[m].dway <= res_way;
              if (res_found) begin
                st = M_AR_RECORD;
                install_q[m].state     <= res_way_state;
                install_q[m].last_seen <= res_way_last;
                install_q[m].kind      <= FILL_FOUND;
              end else if (res_alloc) begin
                st = M_INSTALL;
                install_q[m].state     <= res_pickup ? FS_ESTABLISHED : FS_SYN_ONLY;
                install_q[m].last_seen <= now;
                install_q[m].kind      <= res_pickup ? FILL_PICKUP : FILL_NEW;
                fresh_q[m]             <= 1'b1;
                fstatus_q[m]           <= res_pickup ? LK_PICKUP : LK_NEW;
                freason_q[m]           <= RSN_NONE;
              end else begin
                st = M_WALK;
                forced_q[m] <= 1'b1;
                if (res_full) begin
                  fstatus_q[m] <= cfg.fail_closed ? LK_REJECT : LK_UNTRACKED;
                  freason_q[m] <= cfg.fail_closed ? RSN_TABLE_FULL : RSN_NONE;
                end else begin
                  fstatus_q[m] <= LK_REJECT;
                  freason_q[m] <= RSN_MIDSTREAM;
                end
              end
            end
          end
          M_AR_RECORD: begin
            if (ar_load && ar_idx == MSHR_W'(m)) begin
              st = M_R_RECORD;
            end
          end
          M_R_RECORD: begin
            if (done_valid_q && done_idx_q == MSHR_W'(m)) begin
              if (done_error_q || table_error) begin
                fail = 1'b1;
              end else begin
                if (done_match_q) begin
                  st = M_INSTALL;
                end else begin
                  st = (stale_q[m] || evict_stale[m]) ? M_WAIT_WB : M_RESOLVE;
                  tried_q[m][cand_q[m]] <= 1'b1;
                end
              end
            end
          end
          M_INSTALL: begin
            if (from_tags.install_grant && inst_idx == MSHR_W'(m)) begin
              st = M_INSTALLING;
            end
          end
          M_INSTALLING: begin
            if (from_tags.install_done && from_tags.install_mshr == MSHR_W'(m) && sweep_q[m]) begin
              if (from_tags.install_ok) begin
                st = M_SWEEP;
                sweep_left_q[m][install_q[m].dway] <= 1'b0;
              end else begin
                st = M_WAIT_VICTIM;
              end
            end else if (from_tags.install_done && from_tags.install_mshr == MSHR_W'(m)) begin
              if (from_tags.install_ok) begin
                st = M_WALK;
                pinned_q[m] <= 1'b1;
                cached_q[m][install_q[m].dway] <= 1'b1;
              end else begin
                st = M_WAIT_VICTIM;
              end
            end
          end
          M_WAIT_VICTIM: begin
            if ((from_tags.pin_evt && from_tags.pin_evt_set == bucket_q[m][SET_W-1:0]) || wb.free_evt) begin
              st = M_INSTALL;
            end
          end
          // Ways go to the set pipeline one at a time. A way cached at the
          // read and evicted since is skipped, because DRAM holds it newer
          // than the copy. Packets parked meanwhile replay and park again, so
          // that their resolution reads the bucket afresh.
          M_SWEEP: begin
            if (sweep_left_q[m] == '0) begin
              sweep_q[m] <= 1'b0;
              stale_q[m] <= 1'b1;
              st = (cnt == '0) ? M_IDLE : M_WALK;
            end else if (sweep_cached_q[m][sweep_next[m]] && !cached_q[m][sweep_next[m]]) begin
              sweep_left_q[m][sweep_next[m]] <= 1'b0;
            end else begin
              st = M_INSTALL;
              install_q[m].mshr   <= MSHR_W'(m);
              install_q[m].bucket <= bucket_q[m];
              install_q[m].dway   <= sweep_next[m];
              install_q[m].sweep  <= 1'b1;
              install_q[m].cached <= sweep_cached_q[m][sweep_next[m]];
            end
          end
          M_WALK: begin
            if (popped) begin
              head_q[m]   <= walk_next;
              forced_q[m] <= failed_q[m];
              fresh_q[m]  <= 1'b0;
              pinned_q[m] <= 1'b0;
              cnt = cnt - COUNT_W'(1);
            end
            fly = fly + 2'(popped) - 2'(returned);
            if (returned && from_tags.replay_repark) begin
              if (ncnt == '0) begin
                next_head_q[m] <= from_tags.replay_slot;
                head_syn_q[m]  <= from_tags.replay_syn;
                key_rest_q[m]  <= from_tags.replay_key[KEY_W-1:TAG_KEY_W];
              end
              next_tail_q[m] <= from_tags.replay_slot;
              ncnt = ncnt + COUNT_W'(1);
            end
            // walk done: the reparked list is the next resolution
            if (cnt == '0 && fly == '0) begin
              tried_q[m] <= '0;
              if (ncnt == '0) begin
                st = M_IDLE;
                failed_q[m] <= 1'b0;
              end else begin
                st = (stale_q[m] || evict_stale[m]) ? M_WAIT_WB : M_RESOLVE;
                head_q[m] <= (returned && from_tags.replay_repark && next_count_q[m] == '0)
                             ? from_tags.replay_slot : next_head_q[m];
                tail_q[m] <= (returned && from_tags.replay_repark) ? from_tags.replay_slot : next_tail_q[m];
                cnt  = ncnt;
                ncnt = '0;
              end
            end
          end
          default: begin
          end
        endcase

        // A table error sends every packet of the list out with the
        // table-full outcome, so nothing is read from DRAM until a clear.
        if (fail) begin
          st = M_WALK;
          forced_q[m]  <= 1'b1;
          failed_q[m]  <= 1'b1;
          fstatus_q[m] <= cfg.fail_closed ? LK_REJECT : LK_UNTRACKED;
          freason_q[m] <= cfg.fail_closed ? RSN_TABLE_FULL : RSN_NONE;
        end

        state_q[m]      <= st;
        count_q[m]      <= cnt;
        next_count_q[m] <= ncnt;
        inflight_q[m]   <= fly;
      end
    end
  end

endmodule
