// Set pipeline of the context cache: on-chip tags, LRU, pin and cell counts.
module ndp_flow_tags
  import ndp_pkg::*;
  import ndp_flow_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic      [       4:0] bucket_log2,
    input logic      [TIME_W-1:0] now,
    input timeouts_t              timeouts,

    // NEW LOOKUPS
    input  logic         new_valid,
    output logic         new_ready,
    input  desc_t        new_desc,
    input  logic  [31:0] new_hash,

    // ENTRY OPERATIONS
    input  logic       tcp_valid,
    input  tcp_wr_t    tcp_data,
    input  logic       pin_valid,
    output logic       pin_ready,
    input  pin_rel_t   pin_data,
    input  logic       reset_valid,
    output logic       reset_ready,
    input  reset_cmd_t reset_data,
    input  logic       reentry_valid,
    output logic       reentry_ready,
    // A released segment's scan fields are rebuilt by ndp_tcp.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t       reentry_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // AGING SWEEP
    input  logic                sweep_valid,
    output logic                sweep_ready,
    input  logic [BUCKET_W-1:0] sweep_bucket,
    output logic                sweep_taken,
    output logic                sweep_refused,
    output logic                aged_evt,
    output logic                sweep_free_valid,
    output logic [ ENTRY_W-1:0] sweep_free_entry,

    // MSHR FILE
    input  mshr_view_t from_mshr,
    output tags_out_t  to_mshr,

    // WRITE-BACK BUFFER
    // Free-slot events only wake the MSHRs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wb_view_t  wb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      wb_alloc_en,
    output wb_alloc_t wb_alloc,

    // RECORD STORE COMMANDS
    output logic       cmd_valid,
    output cmd_t       cmd,
    input  logic [2:0] cmd_space,

    // DIRTY MARKS AND CLEAR
    input  logic               st_dirty_en,
    input  logic [ENTRY_W-1:0] st_dirty_entry,
    input  logic               clear_inval,
    output logic               idle,
    output logic               hit_evt,
    output logic               miss_evt
);

  // The TCP part of a write goes to the record store, not through here.
  /* verilator lint_off UNUSEDSIGNAL */
  tcp_wr_t unused_tcp;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_tcp = tcp_data;
  // PIPELINE
  op_t                      sel;
  op_t                      stage1;
  op_t                      stage2;
  logic                     stage2_kill;
  logic                     sel_producer;
  logic      [         1:0] producers;
  logic                     retry;
  logic                     commit_new;
  logic                     replay_grant;
  logic                     install_grant;
  logic                     window_empty;

  // ARRAYS
  logic                     tag_re;
  logic                     meta_re;
  logic                     tag_we;
  set_tag_t                 tag_wdata;
  logic                     meta_we;
  set_meta_t                meta_wdata;

  // STAGE 1 AND 2 DATA
  set_tag_t                 stage1_tag;
  set_tag_t                 stage1_tag_older;
  logic                     stage1_tag_written;
  logic      [    WAYS-1:0] older_match;
  logic      [    WAYS-1:0] kept_match;
  logic                     install_match;
  set_meta_t                stage1_meta;
  desc_t                    stage1_desc;
  logic      [    WAYS-1:0] stage1_match;
  logic      [   MSHRS-1:0] stage1_cam;
  logic      [WB_SLOTS-1:0] stage1_wb_match;
  logic      [    WAYS-1:0] stage1_valid;
  logic      [    WAYS-1:0] stage1_dirty;
  set_tag_t                 stage2_tag;
  set_meta_t                stage2_meta;
  logic      [    WAYS-1:0] stage2_match;
  logic      [   MSHRS-1:0] stage2_cam;
  logic      [WB_SLOTS-1:0] stage2_wb_match;
  flow_key_t                stage2_install_key;

  // STAGE 2 DECISIONS
  logic      [    WAYS-1:0] set_valid;
  logic      [    WAYS-1:0] set_dirty;
  logic      [    WAYS-1:0] hit_vec;
  logic                     hit;
  logic      [         1:0] hit_way;
  logic      [   MSHRS-1:0] cam_live;
  logic                     has_mshr;
  logic      [  MSHR_W-1:0] cam_idx;
  logic                     walking;
  logic                     sweep_op;
  logic      [         1:0] sweep_way;
  logic                     sweep_retire;
  logic                     sweep_write;
  logic                     sweep_go;
  logic                     sweep_mark;
  logic                     sweep_free;
  logic      [WB_SLOTS-1:0] wb_live;
  logic      [         1:0] victim;
  logic                     victim_valid;
  logic                     install_take;

  // OUTCOMES
  logic                     park_en;
  logic                     park_new;
  logic                     park_ovf;
  logic                     alloc_en;
  logic      [  MSHR_W-1:0] park_mshr;
  logic      [  PARK_W-1:0] park_slot;
  logic      [    WAYS-1:0] alloc_cached;
  logic                     replay_repark;
  logic                     replay_free;
  logic                     walk_reparked;   // the overflow walk has parked an entry again
  logic                     evict_en;

  // ISSUE
  // A lookup, replay, install, reset or re-entry that is still in the
  // pipeline may yet give the record store a command, so each one holds a
  // place there.
  assign producers = 2'(stage1.op inside {OP_REPLAY, OP_INSTALL, OP_RESET, OP_REENTRY, OP_NEW})
                   + 2'(stage2.op inside {OP_REPLAY, OP_INSTALL, OP_RESET, OP_REENTRY, OP_NEW});
  assign sel_producer = cmd_space > 3'(producers);

  ndp_flow_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .bucket_log2  (bucket_log2),
      .new_valid    (new_valid),
      .new_ready    (new_ready),
      .new_desc     (new_desc),
      .new_hash     (new_hash),
      .tcp_valid    (tcp_valid),
      .tcp_data     (tcp_data),
      .pin_valid    (pin_valid),
      .pin_ready    (pin_ready),
      .pin_data     (pin_data),
      .reset_valid  (reset_valid),
      .reset_ready  (reset_ready),
      .reset_data   (reset_data),
      .reentry_valid(reentry_valid),
      .reentry_ready(reentry_ready),
      .reentry_data (reentry_data),
      .sweep_valid  (sweep_valid),
      .sweep_ready  (sweep_ready),
      .sweep_bucket (sweep_bucket),
      .replay_valid (from_mshr.replay_valid),
      .replay_req   (from_mshr.replay_req),
      .replay_grant (replay_grant),
      .install_valid(from_mshr.install_valid),
      .install_req  (from_mshr.install_req),
      .install_grant(install_grant),
      .sel_producer (sel_producer),
      .retry        (retry),
      .retry_ptr    (stage2.ptr),
      .commit_new   (commit_new),
      .sel          (sel),
      .window_empty (window_empty)
  );

  assign tag_re  = sel.op inside {OP_REPLAY, OP_INSTALL, OP_RESET, OP_REENTRY, OP_NEW, OP_SWEEP};
  assign meta_re = sel.op != OP_NONE;

  // PIPELINE REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1.op   <= OP_NONE;
      stage2.op   <= OP_NONE;
      stage2_kill <= 1'b0;
    end else begin
      stage1.op   <= sel.op;
      stage2.op   <= stage1.op;
      stage2_kill <= retry && stage1.op == OP_NEW;
    end
  end

  always_ff @(posedge clk) begin
    stage1.ptr         <= sel.ptr;
    stage1.desc        <= sel.desc;
    stage1.bucket      <= sel.bucket;
    stage1.set         <= sel.set;
    stage1.way         <= sel.way;
    stage1.replay      <= sel.replay;
    stage1.install     <= sel.install;
    stage1.tcp         <= sel.tcp;
    stage1.pin         <= sel.pin;
    stage1.dir         <= sel.dir;
    stage2.ptr         <= stage1.ptr;
    stage2.desc        <= stage1_desc;
    stage2.bucket      <= stage1.bucket;
    stage2.set         <= stage1.set;
    stage2.way         <= stage1.way;
    stage2.replay      <= stage1.replay;
    stage2.install     <= stage1.install;
    stage2.tcp         <= stage1.tcp;
    stage2.pin         <= stage1.pin;
    stage2.dir         <= stage1.dir;
    stage2_tag         <= stage1_tag;
    stage2_meta        <= stage1_meta;
    stage2_match       <= stage1_match;
    stage2_cam         <= stage1_cam;
    stage2_wb_match    <= stage1_wb_match;
    stage2_install_key <= from_mshr.install_key;
    set_valid          <= stage1_valid;
    set_dirty          <= stage1_dirty;
  end

  // TAG AND META ARRAYS
  ndp_flow_arrays u_arrays (
      .clk         (clk),
      .rst_n       (rst_n),
      .tag_re      (tag_re),
      .meta_re     (meta_re),
      .raddr       (sel.set),
      .compare_set (stage1.set),
      .tag         (stage1_tag),
      .tag_older   (stage1_tag_older),
      .tag_written (stage1_tag_written),
      .meta        (stage1_meta),
      .valid       (stage1_valid),
      .dirty       (stage1_dirty),
      .tag_we      (tag_we),
      .meta_we     (meta_we),
      .waddr       (stage2.set),
      .tag_wdata   (tag_wdata),
      .meta_wdata  (meta_wdata),
      .fill_en     (install_take),
      .fill_set    (stage2.set),
      .fill_way    (victim),
      .fill_dirty  (stage2.install.kind != FILL_FOUND),
      .retire_en   (sweep_go && stage2.install.cached),
      .retire_set  (stage2.set),
      .retire_way  (sweep_way),
      .mark_a_en   (tcp_valid && (tcp_data.ctx_en || tcp_data.state_en)),
      .mark_a_entry(tcp_data.entry),
      .mark_b_en   (st_dirty_en),
      .mark_b_entry(st_dirty_entry),
      .clear       (clear_inval)
  );

  // STAGE 1: COMPARE
  assign stage1_desc = (stage1.op == OP_REPLAY) ? from_mshr.replay_desc : stage1.desc;

  // The key is compared with the set as it was before this cycle's write and,
  // ahead of the decide stage, with each way that such a write can leave. The
  // install then only selects among the results, so the victim choice stays
  // off the compare.
  always_comb begin
    install_match = stage2_install_key == stage1_desc.key;
    for (int w = 0; w < WAYS; w++) begin
      older_match[w]  = stage1_tag_older.way[w].key == stage1_desc.key;
      kept_match[w]   = stage2_tag.way[w].key == stage1_desc.key;
      stage1_match[w] = older_match[w];
      if (stage1_tag_written) begin
        stage1_match[w] = (victim == 2'(w)) ? install_match : kept_match[w];
      end
    end
    for (int m = 0; m < MSHRS; m++) begin
      stage1_cam[m] = from_mshr.valid[m] && from_mshr.bucket[m] == stage1.bucket;
    end
    for (int s = 0; s < WB_SLOTS; s++) begin
      stage1_wb_match[s] = wb.pending[s] && wb.bucket[s] == stage1.bucket &&
                           wb.tag[s].key == stage1_desc.key[TAG_KEY_W-1:0] &&
                           wb.key_rest[s] == stage1_desc.key[KEY_W-1:TAG_KEY_W];
    end
    if (alloc_en && stage2.bucket == stage1.bucket) begin
      stage1_cam[park_mshr] = 1'b1;
    end
  end

  // STAGE 2: DECIDE
  assign hit_vec      = set_valid & stage2_match;
  assign hit          = |hit_vec;
  assign hit_way      = 2'(onehot_index(64'(hit_vec)));
  assign cam_live     = stage2_cam & from_mshr.valid;
  assign wb_live      = stage2_wb_match & wb.pending;
  assign has_mshr     = |cam_live;
  assign walking      = |(cam_live & from_mshr.walk);

  // one MSHR a bucket
  assign cam_idx      = MSHR_W'(onehot_index(64'(cam_live)));

  // VICTIM AND AGING CHECK
  ndp_flow_victim u_victim (
      .now         (now),
      .timeouts    (timeouts),
      .op          (stage2.op),
      .install     (stage2.install),
      .tag         (stage2_tag),
      .meta        (stage2_meta),
      .set_valid   (set_valid),
      .set_dirty   (set_dirty),
      .wb          (wb),
      .victim      (victim),
      .victim_valid(victim_valid),
      .install_take(install_take),
      .sweep_op    (sweep_op),
      .sweep_way   (sweep_way),
      .sweep_retire(sweep_retire),
      .sweep_write (sweep_write),
      .sweep_go    (sweep_go),
      .sweep_mark  (sweep_mark),
      .sweep_free  (sweep_free),
      .wb_alloc    (wb_alloc)
  );

  // TCP WRITE COUNT
  // A lookup carries the count of TCP writes applied before its read of the
  // cell count, so that ndp_tcp can add the cells of the writes it missed.
  logic [WR_COUNT_W-1:0] wr_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_count <= '0;
    end else if (stage2.op == OP_TCP_WR) begin
      wr_count <= wr_count + WR_COUNT_W'(1);
    end
  end

  assign wb_alloc_en = evict_en || sweep_go;

  // RETIREMENT EVENTS AND HOLD-FREE REQUESTS
  // The aging check reads now, so the event is registered to keep that
  // input off any path to an output.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aged_evt         <= 1'b0;
      sweep_free_valid <= 1'b0;
    end else begin
      aged_evt         <= sweep_go && sweep_retire;
      sweep_free_valid <= sweep_free;
    end
    sweep_free_entry <= {stage2.set, sweep_way};
  end

  // NEW LOOKUP OUTCOME
  // A miss joins its bucket's MSHR whenever there is one. Without one it
  // parks on the overflow list while older misses wait there, or when no
  // MSHR is free, so later hits keep flowing. A bucket therefore never has an
  // MSHR and a packet on the list at once outside a walk, and a flow with a
  // packet on the list is not cached. New lookups are held back while the
  // overflow list replays, because a replay may take an MSHR that a younger
  // miss of the same bucket would join.
  always_comb begin
    retry         = 1'b0;
    commit_new    = 1'b0;
    park_en       = 1'b0;
    park_new      = 1'b0;
    park_ovf      = 1'b0;
    alloc_en      = 1'b0;
    park_mshr     = cam_idx;
    park_slot     = from_mshr.park_free_slot;
    replay_repark = 1'b0;
    replay_free   = 1'b0;
    if (stage2.op == OP_NEW && !stage2_kill) begin
      if (from_mshr.ovf_walk || (has_mshr && walking)) begin
        retry = 1'b1;
      end else if (hit) begin
        commit_new = 1'b1;
      end else if (!from_mshr.park_free_valid) begin
        retry = 1'b1;
      end else begin
        commit_new = 1'b1;
        park_en    = 1'b1;
        park_new   = 1'b1;
        if (!has_mshr && (from_mshr.ovf_busy || !from_mshr.free_valid)) begin
          park_ovf = 1'b1;
        end else if (!has_mshr) begin
          alloc_en  = 1'b1;
          park_mshr = from_mshr.free_idx;
        end
      end
    end
    // An aging visit takes a free MSHR for its bucket, or asks again later.
    if (stage2.op == OP_SWEEP && !has_mshr && from_mshr.free_valid && !from_mshr.ovf_busy) begin
      alloc_en  = 1'b1;
      park_mshr = from_mshr.free_idx;
    end
    if (stage2.op == OP_REPLAY) begin
      park_slot = stage2.replay.slot;
      if (stage2.replay.forced || hit) begin
        replay_free = 1'b1;
      end else if (!stage2.replay.overflow) begin
        replay_repark = 1'b1;
      end else if (has_mshr) begin
        park_en = 1'b1;
      end else if (from_mshr.free_valid && !walk_reparked) begin
        park_en   = 1'b1;
        alloc_en  = 1'b1;
        park_mshr = from_mshr.free_idx;
      end else begin
        replay_repark = 1'b1;
      end
    end
  end

  // Once a walk of the overflow list has parked an entry again, no later
  // entry of the walk takes an MSHR, because it may be a later packet of the
  // same flow. Joining an MSHR that its bucket already holds stays allowed,
  // since new lookups of that bucket join the MSHR too.
  always_ff @(posedge clk) begin
    if (!rst_n || !from_mshr.ovf_walk) begin
      walk_reparked <= 1'b0;
    end else if (stage2.op == OP_REPLAY && stage2.replay.overflow && replay_repark) begin
      walk_reparked <= 1'b1;
    end
  end

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      alloc_cached[w] = 1'b0;
    end
    for (int w = 0; w < WAYS; w++) begin
      if (set_valid[w] && stage2_tag.way[w].bucket == stage2.bucket) begin
        alloc_cached[stage2_tag.way[w].dway] = 1'b1;
      end
    end
  end

  // OUTCOMES TO THE MSHR FILE
  assign evict_en = install_take && victim_valid;
  assign to_mshr.replay_grant = replay_grant;
  assign to_mshr.install_grant = install_grant;
  assign to_mshr.park_en = park_en;
  assign to_mshr.park_new = park_new;
  assign to_mshr.park_ovf = park_ovf;
  assign to_mshr.alloc_en = alloc_en;
  assign to_mshr.alloc_merge = alloc_en && |(wb_live & ~wb.retire) && stage2.op != OP_SWEEP;
  assign to_mshr.alloc_sweep = stage2.op == OP_SWEEP;
  assign sweep_taken = stage2.op == OP_SWEEP && alloc_en;
  assign sweep_refused = stage2.op == OP_SWEEP && !alloc_en;
  assign to_mshr.alloc_slot = WB_W'(onehot_index(64'(wb_live)));
  assign to_mshr.park_mshr = park_mshr;
  assign to_mshr.park_slot = park_slot;
  assign to_mshr.park_desc = stage2.desc;
  assign to_mshr.alloc_bucket = stage2.bucket;
  assign to_mshr.alloc_cached = alloc_cached;
  assign to_mshr.replay_done = stage2.op == OP_REPLAY;
  assign to_mshr.replay_repark = replay_repark;
  assign to_mshr.replay_free = replay_free;
  assign to_mshr.replay_ovf = stage2.replay.overflow;
  assign to_mshr.replay_mshr = stage2.replay.mshr;
  assign to_mshr.replay_slot = stage2.replay.slot;
  assign to_mshr.replay_key = stage2.desc.key;
  assign to_mshr.replay_syn = stage2.desc.flags[TCP_SYN] && !stage2.desc.flags[TCP_ACK];
  assign to_mshr.install_done = stage2.op == OP_INSTALL;
  assign to_mshr.install_ok = sweep_op ? !sweep_write || wb.free_valid : install_take;
  assign to_mshr.install_mshr = stage2.install.mshr;
  assign to_mshr.evict_en = evict_en;
  assign to_mshr.evict_bucket = stage2_tag.way[victim].bucket;
  assign to_mshr.evict_dway = stage2_tag.way[victim].dway;
  assign to_mshr.pin_evt = stage2.op == OP_PIN_REL || (stage2.op == OP_TCP_WR && stage2.tcp.unpin);
  assign to_mshr.pin_evt_set = stage2.set;

  // ARRAY UPDATES AND STORE COMMANDS
  ndp_flow_update u_update (
      .now         (now),
      .stage       (stage2),
      .tag         (stage2_tag),
      .meta        (stage2_meta),
      .install_key (stage2_install_key),
      .hit         (hit),
      .hit_way     (hit_way),
      .proceed     (!stage2_kill && !retry),
      .new_walking (has_mshr && walking),
      .install_take(install_take),
      .victim      (victim),
      .victim_valid(victim_valid),
      .sweep_mark  (sweep_mark),
      .sweep_way   (sweep_way),
      .wb_free_slot(wb.free_slot),
      .wr_count    (wr_count),
      .tag_we      (tag_we),
      .tag_wdata   (tag_wdata),
      .meta_we     (meta_we),
      .meta_wdata  (meta_wdata),
      .cmd_valid   (cmd_valid),
      .cmd         (cmd)
  );

  // STATUS
  assign idle     = stage1.op == OP_NONE && stage2.op == OP_NONE && window_empty;
  assign hit_evt  = stage2.op == OP_NEW && commit_new && hit;
  assign miss_evt = stage2.op == OP_NEW && park_en;

endmodule
