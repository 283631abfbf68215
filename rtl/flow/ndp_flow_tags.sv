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

  localparam int NEW_DEPTH = 4;
  localparam int NEW_PTR_W = 3;

  // fields of a TCP write that the set pipeline keeps
  typedef struct packed {
    flow_state_e              state;
    logic                     state_en;
    logic [FRAME_CELLS_W-1:0] cells_add;
    logic                     unpin;
  } tcp_count_t;

  typedef struct packed {
    op_e                  op;
    logic [NEW_PTR_W-1:0] ptr;
    desc_t                desc;
    logic [BUCKET_W-1:0]  bucket;
    logic [SET_W-1:0]     set;
    logic [1:0]           way;
    replay_t              replay;
    install_t             install;
    tcp_count_t           tcp;
    pin_rel_t             pin;
    logic                 dir;
  } op_t;

  // NEW LOOKUP WINDOW
  // Lookups leave the window only when they commit, so a lookup that cannot
  // proceed is issued again in order together with every younger lookup.
  desc_t                     window_desc         [NEW_DEPTH];
  logic      [         31:0] window_hash         [NEW_DEPTH];
  logic      [NEW_PTR_W-1:0] window_wr;
  logic      [NEW_PTR_W-1:0] window_issue;
  logic      [NEW_PTR_W-1:0] window_head;
  logic                      window_push;
  logic                      window_has_unissued;

  // PIPELINE
  op_t                       sel;
  op_t                       stage1;
  op_t                       stage2;
  logic                      stage2_kill;
  logic                      sel_producer;
  logic      [          1:0] producers;
  logic                      issue_new;
  logic                      retry;
  logic                      commit_new;
  logic      [ BUCKET_W-1:0] bucket_mask;
  logic      [ BUCKET_W-1:0] sel_bucket;

  // ARRAYS
  logic                      tag_re;
  logic                      meta_re;
  logic                      tag_we;
  set_tag_t                  tag_wdata;
  logic                      meta_we;
  set_meta_t                 meta_wdata;

  // STAGE 1 AND 2 DATA
  set_tag_t                  stage1_tag;
  set_meta_t                 stage1_meta;
  desc_t                     stage1_desc;
  logic      [     WAYS-1:0] stage1_match;
  logic      [    MSHRS-1:0] stage1_cam;
  logic      [ WB_SLOTS-1:0] stage1_wb_match;
  logic      [     WAYS-1:0] stage1_valid;
  logic      [     WAYS-1:0] stage1_dirty;
  set_tag_t                  stage2_tag;
  set_meta_t                 stage2_meta;
  logic      [     WAYS-1:0] stage2_match;
  logic      [    MSHRS-1:0] stage2_cam;
  logic      [ WB_SLOTS-1:0] stage2_wb_match;
  flow_key_t                 stage2_install_key;

  // STAGE 2 DECISIONS
  logic      [     WAYS-1:0] set_valid;
  logic      [     WAYS-1:0] set_dirty;
  logic      [     WAYS-1:0] hit_vec;
  logic                      hit;
  logic      [          1:0] hit_way;
  logic      [    MSHRS-1:0] cam_live;
  logic                      has_mshr;
  logic      [   MSHR_W-1:0] cam_idx;
  logic                      walking;
  logic      [     WAYS-1:0] unpinned;
  logic      [     WAYS-1:0] sweep_match;
  logic                      sweep_op;
  logic      [          1:0] sweep_way;
  logic                      sweep_cached_aged;
  logic                      sweep_retire;
  logic                      sweep_go;
  logic      [     WAYS-1:0] written_back;
  logic      [ WB_SLOTS-1:0] wb_live;
  logic      [     WAYS-1:0] free_ways;
  logic      [     WAYS-1:0] syn_ways;
  logic      [          1:0] lru_way;
  logic      [          1:0] victim;
  logic                      victim_found;
  logic                      victim_valid;
  logic                      victim_dirty;
  logic                      install_take;
  set_meta_t                 meta_next;
  set_tag_t                  tag_next;
  logic      [  ENTRY_W-1:0] stage2_entry;

  // OUTCOMES
  logic                      replay_grant;
  logic                      install_grant;
  logic                      park_en;
  logic                      park_new;
  logic                      park_ovf;
  logic                      alloc_en;
  logic      [   MSHR_W-1:0] park_mshr;
  logic      [   PARK_W-1:0] park_slot;
  logic      [     WAYS-1:0] alloc_cached;
  logic                      replay_repark;
  logic                      replay_free;
  logic                      evict_en;

  // ISSUE
  assign bucket_mask = ~({BUCKET_W{1'b1}} << bucket_log2);
  assign new_ready = (window_wr - window_head) != NEW_PTR_W'(NEW_DEPTH);
  assign window_push = new_valid && new_ready;
  assign window_has_unissued = window_issue != window_wr;
  assign producers = 2'(stage1.op inside {OP_REPLAY, OP_INSTALL, OP_RESET, OP_REENTRY, OP_NEW})
                   + 2'(stage2.op inside {OP_REPLAY, OP_INSTALL, OP_RESET, OP_REENTRY, OP_NEW});
  assign sel_producer = cmd_space > 3'(producers);

  // HELD SEGMENT DESCRIPTOR
  // A released segment is looked up by its cache entry, so its key is not
  // needed; the rest of the descriptor comes back from its job.
  desc_t reentry_desc;

  always_comb begin
    reentry_desc           = '0;
    reentry_desc.handle    = reentry_data.handle;
    reentry_desc.frame_len = reentry_data.frame_len;
    reentry_desc.cells     = reentry_data.cells;
    reentry_desc.port      = reentry_data.port;
    reentry_desc.is_v6     = reentry_data.is_v6;
    reentry_desc.dir       = reentry_data.dir;
    reentry_desc.l3_off    = reentry_data.l3_off;
    reentry_desc.l4_off    = reentry_data.l4_off;
    reentry_desc.pay_off   = reentry_data.pay_off;
    reentry_desc.pay_len   = reentry_data.pay_len;
    reentry_desc.seq       = reentry_data.seq;
    reentry_desc.ack       = reentry_data.ack;
    reentry_desc.flags     = reentry_data.flags;
    reentry_desc.window    = reentry_data.window;
  end

  always_comb begin
    sel           = '0;
    sel.op        = OP_NONE;
    pin_ready     = 1'b0;
    replay_grant  = 1'b0;
    install_grant = 1'b0;
    reset_ready   = 1'b0;
    sweep_ready   = 1'b0;
    reentry_ready = 1'b0;
    issue_new     = 1'b0;
    sel_bucket    = window_hash[window_issue[1:0]][BUCKET_W-1:0] & bucket_mask;
    if (tcp_valid) begin
      sel.op            = OP_TCP_WR;
      sel.tcp.state     = tcp_data.state;
      sel.tcp.state_en  = tcp_data.state_en;
      sel.tcp.cells_add = tcp_data.cells_add;
      sel.tcp.unpin     = tcp_data.unpin;
      sel.set           = tcp_data.entry[ENTRY_W-1:2];
      sel.way           = tcp_data.entry[1:0];
    end else if (pin_valid) begin
      pin_ready = 1'b1;
      sel.op    = OP_PIN_REL;
      sel.pin   = pin_data;
      sel.set   = pin_data.entry[ENTRY_W-1:2];
      sel.way   = pin_data.entry[1:0];
    end else if (from_mshr.replay_valid && sel_producer) begin
      replay_grant = 1'b1;
      sel.op       = OP_REPLAY;
      sel.replay   = from_mshr.replay_req;
      sel.bucket   = from_mshr.replay_req.bucket;
      sel.set      = from_mshr.replay_req.bucket[SET_W-1:0];
    end else if (from_mshr.install_valid && sel_producer) begin
      install_grant = 1'b1;
      sel.op        = OP_INSTALL;
      sel.install   = from_mshr.install_req;
      sel.bucket    = from_mshr.install_req.bucket;
      sel.set       = from_mshr.install_req.bucket[SET_W-1:0];
    end else if (sweep_valid) begin
      sweep_ready = 1'b1;
      sel.op      = OP_SWEEP;
      sel.bucket  = sweep_bucket;
      sel.set     = sweep_bucket[SET_W-1:0];
    end else if (reset_valid && sel_producer) begin
      reset_ready = 1'b1;
      sel.op      = OP_RESET;
      sel.set     = reset_data.entry[ENTRY_W-1:2];
      sel.way     = reset_data.entry[1:0];
      sel.dir     = reset_data.dir;
    end else if (reentry_valid && sel_producer) begin
      reentry_ready = 1'b1;
      sel.op        = OP_REENTRY;
      sel.desc      = reentry_desc;
      sel.set       = reentry_data.entry[ENTRY_W-1:2];
      sel.way       = reentry_data.entry[1:0];
    end else if (window_has_unissued && !retry && sel_producer) begin
      issue_new  = 1'b1;
      sel.op     = OP_NEW;
      sel.ptr    = window_issue;
      sel.desc   = window_desc[window_issue[1:0]];
      sel.bucket = sel_bucket;
      sel.set    = sel_bucket[SET_W-1:0];
    end
  end

  assign tag_re  = sel.op inside {OP_REPLAY, OP_INSTALL, OP_RESET, OP_REENTRY, OP_NEW, OP_SWEEP};
  assign meta_re = sel.op != OP_NONE;

  always_ff @(posedge clk) begin
    if (window_push) begin
      window_desc[window_wr[1:0]] <= new_desc;
      window_hash[window_wr[1:0]] <= new_hash;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_wr    <= '0;
      window_issue <= '0;
      window_head  <= '0;
    end else begin
      if (window_push) begin
        window_wr <= window_wr + NEW_PTR_W'(1);
      end
      if (retry) begin
        window_issue <= stage2.ptr;
      end else if (issue_new) begin
        window_issue <= window_issue + NEW_PTR_W'(1);
      end
      if (commit_new) begin
        window_head <= window_head + NEW_PTR_W'(1);
      end
    end
  end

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

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      stage1_match[w] = stage1_tag.way[w].key == stage1_desc.key;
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
  assign hit_way      = first_way(hit_vec);
  assign cam_live     = stage2_cam & from_mshr.valid;
  assign wb_live      = stage2_wb_match & wb.pending;
  assign has_mshr     = |cam_live;
  assign walking      = |(cam_live & from_mshr.walk);
  assign stage2_entry = {stage2.set, stage2.way};

  // one MSHR a bucket
  assign cam_idx      = MSHR_W'(onehot_index(64'(cam_live)));

  // VICTIM
  // A dirty way whose earlier copy is still in the write-back buffer waits
  // for that copy's responses, so two writes of one way are never unordered.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      // Counts of invalid ways are left over from reset or a clear.
      written_back[w] = 1'b0;
      for (int s = 0; s < WB_SLOTS; s++) begin
        if (wb.pending[s] && wb.bucket[s] == stage2_tag.way[w].bucket &&
            wb.dway[s] == stage2_tag.way[w].dway) begin
          written_back[w] = 1'b1;
        end
      end
      unpinned[w]  = !set_valid[w] ||
                     (stage2_meta.way[w].pin == '0 && !(set_dirty[w] && written_back[w]));
      free_ways[w] = unpinned[w] && !set_valid[w];
      syn_ways[w] = unpinned[w] && set_valid[w] && stage2_meta.way[w].state == FS_SYN_ONLY;
    end
    lru_way = plru_pick(stage2_meta.plru, unpinned);
    if (|free_ways) begin
      victim = first_way(free_ways);
    end else if (|syn_ways) begin
      victim = first_way(syn_ways);
    end else begin
      victim = lru_way;
    end
    victim_found = |unpinned;
    victim_valid = set_valid[victim];
    victim_dirty = set_dirty[victim];
    install_take = stage2.op == OP_INSTALL && !stage2.install.sweep && victim_found &&
                   !(victim_valid && victim_dirty && !wb.free_valid);
  end

  // NEW LOOKUP OUTCOME
  // A miss that finds no MSHR while none is free, or while older misses wait
  // on the overflow list, parks there so later hits keep flowing. New
  // lookups are held back while the overflow list replays, because a replay
  // may take an MSHR that a younger miss of the same bucket would join.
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
      end else if (from_mshr.free_valid) begin
        park_en   = 1'b1;
        alloc_en  = 1'b1;
        park_mshr = from_mshr.free_idx;
      end else begin
        replay_repark = 1'b1;
      end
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
  assign to_mshr.install_ok = sweep_op ? !sweep_retire || wb.free_valid : install_take;
  assign to_mshr.install_mshr = stage2.install.mshr;
  assign to_mshr.evict_en = evict_en;
  assign to_mshr.evict_bucket = stage2_tag.way[victim].bucket;
  assign to_mshr.evict_dway = stage2_tag.way[victim].dway;
  assign to_mshr.evict_dirty = victim_dirty;
  assign to_mshr.pin_evt = stage2.op == OP_PIN_REL || (stage2.op == OP_TCP_WR && stage2.tcp.unpin);
  assign to_mshr.pin_evt_set = stage2.set;

  // AGING CHECK OF ONE WAY
  // A cached way is judged by its on-chip state and last-seen time and is
  // retired only while no packet pins it. A way held in DRAM alone was
  // judged by the MSHR from the bucket.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      sweep_match[w] = set_valid[w] && stage2_tag.way[w].bucket == stage2.install.bucket &&
                       stage2_tag.way[w].dway == stage2.install.dway;
    end
  end

  assign sweep_op = stage2.op == OP_INSTALL && stage2.install.sweep;
  assign sweep_way = 2'(onehot_index(64'(sweep_match)));
  assign sweep_cached_aged = |sweep_match && stage2_meta.way[sweep_way].pin == '0 && way_aged(
      stage2_meta.way[sweep_way].state, stage2_meta.way[sweep_way].last_seen, now, timeouts
  );
  assign sweep_retire = sweep_op && (stage2.install.cached ? sweep_cached_aged : 1'b1);
  assign sweep_go = sweep_retire && wb.free_valid;
  assign aged_evt = sweep_go;

  // WRITE-BACK ALLOCATION
  assign wb_alloc_en = (evict_en && victim_dirty) || sweep_go;

  always_comb begin
    wb_alloc.bucket = stage2_tag.way[victim].bucket;
    wb_alloc.dway = stage2_tag.way[victim].dway;
    wb_alloc.tag = make_tag(
      stage2_tag.way[victim].key[TAG_KEY_W-1:0],
      stage2_meta.way[victim].state,
      stage2_meta.way[victim].last_seen
    );
    wb_alloc.key_rest = stage2_tag.way[victim].key[KEY_W-1:TAG_KEY_W];
    wb_alloc.retire = 1'b0;
    if (sweep_op) begin
      wb_alloc.bucket   = stage2.install.bucket;
      wb_alloc.dway     = stage2.install.dway;
      wb_alloc.tag      = '0;
      wb_alloc.key_rest = '0;
      wb_alloc.retire   = 1'b1;
    end
  end

  // ARRAY UPDATES
  always_comb begin
    meta_next = stage2_meta;
    tag_next  = stage2_tag;
    meta_we   = 1'b0;
    tag_we    = 1'b0;
    case (stage2.op)
      OP_TCP_WR: begin
        meta_we = 1'b1;
        meta_next.way[stage2.way].cells = stage2_meta.way[stage2.way].cells
                                          + CELL_CNT_W'(stage2.tcp.cells_add);
        if (stage2.tcp.state_en) begin
          meta_next.way[stage2.way].state = stage2.tcp.state;
        end
        if (stage2.tcp.unpin) begin
          meta_next.way[stage2.way].pin = stage2_meta.way[stage2.way].pin - PIN_W'(1);
        end
      end
      // A reset command pins its entry until ndp_tcp's write for it lands, so
      // the entry cannot be refilled in between.
      OP_RESET: begin
        meta_we = 1'b1;
        meta_next.way[stage2.way].pin = stage2_meta.way[stage2.way].pin + PIN_W'(1);
      end
      OP_PIN_REL: begin
        meta_we = 1'b1;
        meta_next.way[stage2.way].pin = stage2_meta.way[stage2.way].pin - PIN_W'(1);
        meta_next.way[stage2.way].cells = stage2_meta.way[stage2.way].cells
                                          - CELL_CNT_W'(stage2.pin.cells_sub);
      end
      OP_NEW, OP_REPLAY: begin
        if (hit && !stage2_kill && !retry && !(stage2.op == OP_REPLAY && stage2.replay.forced))
        begin
          meta_we = 1'b1;
          if (!(stage2.op == OP_REPLAY && stage2.replay.pinned)) begin
            meta_next.way[hit_way].pin = stage2_meta.way[hit_way].pin + PIN_W'(1);
          end
          meta_next.way[hit_way].last_seen = now;
          meta_next.plru                   = plru_touch(stage2_meta.plru, hit_way);
        end
      end
      OP_INSTALL: begin
        if (install_take) begin
          meta_we                         = 1'b1;
          tag_we                          = 1'b1;
          meta_next.way[victim].state     = stage2.install.state;
          meta_next.way[victim].last_seen = stage2.install.last_seen;
          // The head of the waiting packets is the installed flow, so its pin
          // is taken here to keep the entry from being chosen again before it
          // replays.
          meta_next.way[victim].pin       = PIN_W'(1);
          meta_next.way[victim].cells     = '0;
          meta_next.plru                  = plru_touch(stage2_meta.plru, victim);
          tag_next.way[victim].key        = stage2_install_key;
          tag_next.way[victim].bucket     = stage2.install.bucket;
          tag_next.way[victim].dway       = stage2.install.dway;
        end
      end
      default: begin
      end
    endcase
    meta_wdata = meta_next;
    tag_wdata  = tag_next;
  end

  // COMMANDS TO THE RECORD STORE
  always_comb begin
    cmd_valid = 1'b0;
    cmd       = '0;
    cmd.mshr  = stage2.install.mshr;
    cmd.kind  = stage2.install.kind;
    case (stage2.op)
      OP_NEW, OP_REPLAY: begin
        cmd.desc    = stage2.desc;
        cmd.entry   = {stage2.set, hit_way};
        cmd.flow_id = {stage2_tag.way[hit_way].bucket, stage2_tag.way[hit_way].dway};
        if (stage2.op == OP_REPLAY && stage2.replay.forced) begin
          cmd_valid   = 1'b1;
          cmd.status  = stage2.replay.status;
          cmd.reason  = stage2.replay.reason;
          cmd.entry   = '0;
          cmd.flow_id = {stage2.bucket, 2'd0};
        end else if (hit && !stage2_kill && !retry && !(stage2.op == OP_NEW && has_mshr && walking))
        begin
          cmd_valid = 1'b1;
          cmd.status   = (stage2.op == OP_REPLAY && stage2.replay.fresh) ?
                         stage2.replay.status : LK_HIT;
          cmd.read_ctx = 1'b1;
          cmd.cells = stage2_meta.way[hit_way].cells;
          cmd.sole_pin = stage2_meta.way[hit_way].pin ==
                         ((stage2.op == OP_REPLAY && stage2.replay.pinned) ? PIN_W'(1) : '0);
        end
      end
      OP_INSTALL: begin
        cmd_valid   = install_take;
        cmd.fill    = 1'b1;
        cmd.state   = stage2.install.state;
        cmd.entry   = {stage2.set, victim};
        cmd.wb_en   = victim_valid && victim_dirty;
        cmd.wb_slot = wb.free_slot;
        cmd.merge_slot = stage2.install.wb_slot;
      end
      OP_RESET: begin
        cmd_valid    = 1'b1;
        cmd.status   = LK_RESET_CMD;
        cmd.entry    = stage2_entry;
        cmd.flow_id  = {stage2_tag.way[stage2.way].bucket, stage2_tag.way[stage2.way].dway};
        cmd.desc.dir = stage2.dir;
        cmd.read_ctx = 1'b1;
      end
      // The held segment still holds the pin it took at its first lookup,
      // so the entry is the same flow and no pin is taken here.
      OP_REENTRY: begin
        cmd_valid    = 1'b1;
        cmd.status   = LK_REENTRY;
        cmd.desc     = stage2.desc;
        cmd.entry    = stage2_entry;
        cmd.flow_id  = {stage2_tag.way[stage2.way].bucket, stage2_tag.way[stage2.way].dway};
        cmd.cells    = stage2_meta.way[stage2.way].cells;
        cmd.read_ctx = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // STATUS
  assign idle     = stage1.op == OP_NONE && stage2.op == OP_NONE && window_wr == window_head;
  assign hit_evt  = stage2.op == OP_NEW && commit_new && hit;
  assign miss_evt = stage2.op == OP_NEW && park_en;

endmodule
