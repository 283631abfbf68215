// Invariants of the flow table: pins, victims, keys, MSHRs and queues.
module ndp_flow_chk
  import ndp_pkg::*;
  import ndp_flow_pkg::*;
#(
    parameter int BUCKET_LSB = 7,
    parameter int LINE_W     = AXI_ADDR_W - BUCKET_LSB
) (
    input logic clk,
    input logic rst_n,

    // SET PIPELINE
    input logic                          pin_op,
    input logic      [        PIN_W-1:0] pin_count,
    input logic                          install_take,
    input logic      [        PIN_W-1:0] victim_pin,
    input logic                          victim_valid,
    input logic      [         WAYS-1:0] set_valid,
    input logic      [              1:0] victim,
    input set_tag_t                      set_tag,
    input logic      [         WAYS-1:0] set_match,        // stage 2's key compare
    input flow_key_t                     set_key,          // stage 2's looked-up key
    input flow_key_t                     install_key,
    input logic                          pinned_replay,
    input logic                          hit_op,
    input logic      [         WAYS-1:0] hit_vec,
    input logic                          cmd_valid,
    input logic                          cmd_ready,
    input logic                          query_push,       // a victim's ends are asked for
    input logic                          query_ready,
    input logic                          answer_valid,
    input logic                          answer_ready,
    input logic                          park_en,
    input logic                          park_new,
    input logic                          park_free_valid,
    input logic                          tag_read,         // stage 2 holds an op that read the tags
    input logic      [        SET_W-1:0] stage2_set,
    input logic      [         WAYS-1:0] set_dirty,
    input set_bits_t                     bits_held,        // stage 2's set in the registers
    input bits_update_t                  bits_pending,     // written to them in this cycle
    input logic                          tag_we,
    input set_tag_t                      tag_wdata,
    input logic                          new_hit,
    input logic      [      ENTRY_W-1:0] new_hit_entry,
    input logic      [      ENTRY_W-1:0] install_entry,
    input logic      [       MSHR_W-1:0] install_mshr,
    input logic      [     BUCKET_W-1:0] install_bucket,
    input logic      [              1:0] install_dway,
    input logic                          install_merge,
    input logic                          merge_held,
    input logic                          swept_cached,     // a cached way is retired
    input logic      [        PIN_W-1:0] swept_pin,
    input logic                          swept_mark,       // a cached way takes the age mark
    input logic                          swept_found,      // the visited way is cached
    input flow_state_e                   swept_state,
    input logic      [       TIME_W-1:0] swept_seen,
    input logic                          swept_marked,     // the way carries the age mark
    input logic      [      ENTRY_W-1:0] swept_entry,
    input logic                          swept_marking,
    input logic      [       TIME_W-1:0] sweep_now,
    input timeouts_t                     sweep_timeouts,
    input logic                          free_decided,     // an idle pinned way asks for a hold free
    input logic                          free_valid,
    input logic      [      ENTRY_W-1:0] free_entry,
    input logic                          mark_write,       // a way in DRAM alone takes it
    input logic                          pin_cells_op,
    input logic      [   CELL_CNT_W-1:0] cells_count,
    input logic      [FRAME_CELLS_W-1:0] cells_sub,
    input logic                          replay_offered,   // replay valid with nothing above it
    input logic                          replay_grant,
    input logic                          list_pop,         // the overflow walk takes a packet
    input logic      [       PARK_W-1:0] list_pop_slot,

    // ENTRY PORTS
    input logic tcp_wr_valid,
    input logic pin_rel_valid,
    input logic pin_rel_ready,

    // MSHR FILE
    input logic                              alloc_en,
    input logic [BUCKET_W-1:0]               alloc_bucket,
    input logic [   MSHRS-1:0]               mshr_valid,
    input logic [   MSHRS-1:0][BUCKET_W-1:0] mshr_bucket,
    input logic                              mshr_free_valid,
    input logic [   MSHRS-1:0]               mshr_walk,
    input logic [   MSHRS-1:0]               mshr_moving,      // walks, installs or reads a record
    input logic                              res_valid,
    input logic [  MSHR_W-1:0]               res_idx,
    input logic [   MSHRS-1:0]               mshr_failed,      // walking out a table error
    input logic                              read_error,
    input logic [  MSHR_W-1:0]               read_error_idx,

    // WRITE-BACK BUFFER
    input logic                  wb_alloc_en,
    input logic [  BUCKET_W-1:0] wb_alloc_bucket,
    input logic [           1:0] wb_alloc_dway,
    input logic [  WB_SLOTS-1:0] wb_busy,
    input logic [  BUCKET_W-1:0] wb_bucket      [WB_SLOTS],
    input logic [           1:0] wb_dway        [WB_SLOTS],
    input logic [AXI_ADDR_W-1:0] bucket_base,

    // RESULT CHANNEL
    input logic    lookup_valid,
    input logic    lookup_ready,
    input lookup_t lookup_data,

    // DRAM
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [    LINE_W-1:0] aw_line,
    input logic                  aw_ends,          // the address is of the end table
    input logic [           7:0] awlen,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  wlast,
    input logic [    KEEP_W-1:0] wstrb,
    input logic                  rvalid,
    input logic                  rready,
    input logic                  rlast,
    input logic [  AXI_ID_W-1:0] rid,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] bid,

    // PINS HELD PER ENTRY, at the set pipeline's ports and its arrays
    input logic                  sel_unpin,        // a TCP write or pin release is selected
    input logic [   ENTRY_W-1:0] sel_unpin_entry,
    input logic                  sel_pinned,       // a replay whose pin was taken at install
    input logic                  out_valid,
    input logic                  out_fill,
    input logic                  out_read_ctx,
    input lk_status_e            out_status,
    input logic [   ENTRY_W-1:0] out_entry,
    input logic                  meta_we,
    input logic                  tag_wr,
    input logic [     SET_W-1:0] array_waddr,
    // Only the pin counts of a meta write are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input set_meta_t             meta_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input set_tag_t              array_tag_wdata,
    input logic                  retire_en,
    input logic [     SET_W-1:0] retire_set,
    input logic [           1:0] retire_way,
    input logic                  clear_inval,

    // MISS BOUND, at the MSHR file
    input logic                  miss_done_valid,  // decoded last beat of a read
    input logic [    MSHR_W-1:0] miss_done_idx,
    input logic                  miss_done_ok,     // no error and the key rest matches
    input logic                  miss_done_table,  // the record keeps an end in the end table
    input logic                  miss_done_error,
    input logic [     MSHRS-1:0] miss_record,      // reading a record
    input logic [     MSHRS-1:0] miss_ends,        // reading the end table
    input logic                  miss_table_error,
    input logic [     MSHRS-1:0] miss_inst_req,
    input logic [     MSHRS-1:0] miss_walk_req,
    input logic [    MSHR_W-1:0] miss_inst_idx,
    input logic [    MSHR_W-1:0] miss_walk_idx,
    input logic                  miss_ovf_walk,
    input logic [      PARK_W:0] miss_count     [MSHRS],
    // Only the grants, parks and install outcomes are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input tags_out_t             miss_tags
    /* verilator lint_on UNUSEDSIGNAL */
);

  // START-UP GUARD
  // Properties that look back one edge are gated on $past(rst_n), and those
  // that look ahead on the sampled rst_n, so a one-edge reset is never judged
  // against the edge after it.
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  logic [   MSHRS-1:0] alloc_match;
  logic [    WAYS-1:0] key_dup;
  logic [    WAYS-1:0] key_match;
  logic [    WAYS-1:0] way_cached;
  logic [WB_SLOTS-1:0] wb_same_way;
  logic [WB_SLOTS-1:0] wb_install_way;
  logic [   MSHRS-1:0] replay_guard_q;
  logic [ ENTRY_W-1:0] replay_entry_q   [   MSHRS];
  logic [   MSHRS-1:0] guard_hit;
  logic [   MSHRS-1:0] read_raced_q;
  logic [   MSHRS-1:0] read_raced;
  logic [   MSHRS-1:0] bucket_ar;
  logic [   MSHRS-1:0] failed_walking;
  set_bits_t           bits_now;

  // DRAM ACCESSES IN FLIGHT, by bucket line
  logic [   MSHRS-1:0] bucket_read_q;
  logic [  LINE_W-1:0] read_line_q      [   MSHRS];
  logic [WB_SLOTS-1:0] tag_write_q;
  logic [  LINE_W-1:0] write_line_q     [WB_SLOTS];
  logic [         1:0] slot_out_q       [WB_SLOTS];
  logic [WB_SLOTS-1:0] read_meets_write;
  logic                tag_aw;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      alloc_match[m] = mshr_valid[m] && mshr_bucket[m] == alloc_bucket;
      guard_hit[m] = replay_guard_q[m] && mshr_walk[m] && replay_entry_q[m] == new_hit_entry;
      read_raced[m]  = read_raced_q[m] ||
                       (wb_alloc_en && mshr_valid[m] && mshr_bucket[m] == wb_alloc_bucket);
      failed_walking[m] = !mshr_failed[m] || mshr_walk[m];
      bucket_ar[m]   = arvalid && arready && arid == AXI_ID_W'(m) &&
                       araddr == bucket_base + (AXI_ADDR_W'(mshr_bucket[m]) << 7);
    end
    for (int w = 0; w < WAYS; w++) begin
      key_dup[w] = 2'(w) != victim && set_valid[w] && set_tag.way[w].key == install_key;
      key_match[w] = set_tag.way[w].key == set_key;
      way_cached[w] = set_valid[w] && set_tag.way[w].bucket == install_bucket &&
                      set_tag.way[w].dway == install_dway;
    end
    for (int s = 0; s < WB_SLOTS; s++) begin
      wb_same_way[s] = wb_busy[s] && wb_bucket[s] == wb_alloc_bucket && wb_dway[s] == wb_alloc_dway;
      wb_install_way[s] = wb_busy[s] && wb_bucket[s] == install_bucket &&
                          wb_dway[s] == install_dway;
    end
  end

  // REPLAY GUARD
  // An installed entry stays guarded until its MSHR's walk ends or another
  // flow is installed there.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_guard_q <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (install_take && install_mshr == MSHR_W'(m)) begin
          replay_guard_q[m] <= 1'b1;
          replay_entry_q[m] <= install_entry;
        end else if (!mshr_walk[m] || (install_take && install_entry == replay_entry_q[m])) begin
          replay_guard_q[m] <= 1'b0;
        end
      end
    end
  end

  // BUCKET READS RACED BY A WRITE-BACK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_raced_q <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (bucket_ar[m]) begin
          read_raced_q[m] <= 1'b0;
        end else if (!mshr_valid[m]) begin
          read_raced_q[m] <= 1'b0;
        end else begin
          read_raced_q[m] <= read_raced[m];
        end
      end
    end
  end

  // BUS TRACKING
  assign tag_aw = awvalid && awready && awid != CLEAR_ID && awlen == 8'd0 && !aw_ends;

  always_comb begin
    for (int s = 0; s < WB_SLOTS; s++) begin
      read_meets_write[s] = 1'b0;
      for (int m = 0; m < MSHRS; m++) begin
        if (bucket_read_q[m] && tag_write_q[s] && read_line_q[m] == write_line_q[s]) begin
          read_meets_write[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bucket_read_q <= '0;
      tag_write_q   <= '0;
      for (int s = 0; s < WB_SLOTS; s++) begin
        slot_out_q[s] <= '0;
      end
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (bucket_ar[m]) begin
          bucket_read_q[m] <= 1'b1;
          read_line_q[m]   <= araddr[AXI_ADDR_W-1:BUCKET_LSB];
        end else if (rvalid && rready && rlast && rid == AXI_ID_W'(m)) begin
          bucket_read_q[m] <= 1'b0;
        end
      end
      for (int s = 0; s < WB_SLOTS; s++) begin
        logic [1:0] count;
        count = slot_out_q[s];
        if (awvalid && awready && awid == AXI_ID_W'(s)) begin
          count = count + 2'd1;
        end
        if (bvalid && bready && bid == AXI_ID_W'(s)) begin
          count = count - 2'd1;
        end
        slot_out_q[s] <= count;
        if (tag_aw && awid == AXI_ID_W'(s)) begin
          tag_write_q[s]  <= 1'b1;
          write_line_q[s] <= aw_line;
        end else if (count == '0) begin
          tag_write_q[s] <= 1'b0;
        end
      end
    end
  end

  // TABLE ERRORS
  // an MSHR whose read failed walks its packets out next
  a_error_walks :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && read_error |=> mshr_walk[$past(
      read_error_idx
  )]);

  a_failed_walks :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) failed_walking == '1);

  // PINS
  a_pin_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pin_op |-> pin_count != '0);

  // a packet's TCP write is applied before its pin release
  a_tcp_before_pin :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pin_rel_valid && pin_rel_ready |-> !tcp_wr_valid);

  a_cells_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pin_cells_op |-> cells_count >= CELL_CNT_W'(cells_sub));

  a_victim_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    install_take && victim_valid |-> victim_pin == '0);

  // KEYS
  a_key_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    install_take |-> key_dup == '0);

  // the installed flow's first packet holds the pin taken at install
  a_pinned_replay_hits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pinned_replay |-> hit_vec != '0);

  // stage 2 sees every tag, valid and dirty update of the cycles before
  a_tags_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && tag_read && $past(
      tag_we
  ) && $past(
      stage2_set
  ) == stage2_set |-> set_tag == $past(
      tag_wdata
  ));

  // the compare made ahead of the write matches the tag that stage 2 holds,
  // on the valid ways, as only those can hit; the keys of a way never
  // written stay unknown on a four-state simulator
  a_match_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tag_read |-> (set_match & set_valid) == (key_match & set_valid));

  assign bits_now = bits_stored(bits_held, stage2_set, bits_pending);

  a_valid_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tag_read |-> set_valid == bits_now.valid && set_dirty == bits_now.dirty);

  // a new packet never hits an entry whose parked packets still replay
  a_replay_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) new_hit |-> guard_hit == '0);

  a_replay_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    replay_offered |-> replay_grant);

  // WAYS
  // no install names a DRAM way that is cached or still being written back
  a_way_not_cached :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    install_take |-> way_cached == '0);

  a_way_not_in_wb :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    install_take && !install_merge |-> wb_install_way == '0);

  // AGING SWEEP
  a_swept_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    swept_cached |-> swept_pin == '0);

  // a hold-free request names a cached way that is idle and pinned
  logic swept_idle;
  assign swept_idle = way_aged(swept_state, swept_seen, sweep_now, sweep_timeouts) ||
                      (swept_marking && swept_marked);

  a_marked_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    swept_mark |-> swept_found && !swept_idle);

  a_free_pinned_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    free_decided |-> swept_found && swept_pin != '0 && swept_idle);

  a_free_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && free_decided |=> free_valid && free_entry == $past(
      swept_entry
  ));

  a_free_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && free_valid |-> $past(
      free_decided
  ));

  // the first byte written for a mark is never that of a cached way
  logic mark_cached;
  always_comb begin
    mark_cached = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (set_valid[w] && set_tag.way[w].bucket == wb_alloc_bucket &&
          set_tag.way[w].dway == wb_alloc_dway) begin
        mark_cached = 1'b1;
      end
    end
  end

  a_mark_not_cached :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    wb_alloc_en && mark_write |-> !mark_cached);

  // the slot a merge takes its record from is kept until the store reads it
  a_merge_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    install_take && install_merge |-> merge_held);

  // a bucket read and a tag write of one bucket are never in flight together
  a_read_apart_from_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_meets_write == '0);

  a_one_wb_per_way :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    wb_alloc_en |-> wb_same_way == '0);

  // a bucket copy raced by a write-back of its bucket is read again
  a_raced_read_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && res_valid && read_raced[res_idx] |=> !mshr_moving[$past(
      res_idx
  )]);

  a_hit_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) hit_op |-> $onehot0(hit_vec));

  // MSHRS
  a_one_mshr_per_bucket :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    alloc_en |-> alloc_match == '0);

  // OVERFLOW LIST APART FROM THE MSHRS
  // Outside a walk no bucket has an MSHR and a packet on the overflow list,
  // so a packet that joins an MSHR has no older packet of its flow there.
  logic [PARK_DEPTH-1:0] listed_q;
  logic [  BUCKET_W-1:0] listed_bucket_q[PARK_DEPTH];
  logic [PARK_DEPTH-1:0] listed_clash;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed_q <= '0;
    end else begin
      if (list_pop) begin
        listed_q[list_pop_slot] <= 1'b0;
      end
      if (miss_tags.park_en && miss_tags.park_ovf) begin
        listed_q[miss_tags.park_slot] <= 1'b1;
      end
      if (miss_tags.replay_done && miss_tags.replay_ovf && miss_tags.replay_repark) begin
        listed_q[miss_tags.replay_slot] <= 1'b1;
      end
    end
    if (miss_tags.park_en && miss_tags.park_ovf) begin
      listed_bucket_q[miss_tags.park_slot] <= miss_tags.alloc_bucket;
    end
  end

  always_comb begin
    for (int s = 0; s < PARK_DEPTH; s++) begin
      listed_clash[s] = 1'b0;
      for (int m = 0; m < MSHRS; m++) begin
        if (listed_q[s] && mshr_valid[m] && mshr_bucket[m] == listed_bucket_q[s]) begin
          listed_clash[s] = 1'b1;
        end
      end
    end
  end

  a_list_apart_from_mshrs :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !miss_ovf_walk |-> listed_clash == '0);

  a_mshr_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) alloc_en |-> mshr_free_valid);

  // The MSHR state update decides a taken MSHR apart from the busy states.
  a_mshr_taken_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   miss_tags.alloc_en |-> !mshr_valid[miss_tags.park_mshr]);

  // QUEUES
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    park_en && park_new |-> park_free_valid);

  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cmd_valid |-> cmd_ready);

  // ends queries and answers never outnumber the queued commands
  a_query_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) query_push |-> query_ready);

  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    answer_valid |-> answer_ready);

  // RESULT CHANNEL
  a_lookup_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup_data
  ));

  // DRAM IDS
  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    arvalid |-> arid[AXI_ID_W-1] == 1'b0 && {1'b0, arid[AXI_ID_W-2:0]} < AXI_ID_W'(MSHRS));

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    awvalid |-> awid == CLEAR_ID || awid < AXI_ID_W'(WB_SLOTS));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && arvalid && !arready |=> arvalid && $stable(
      arid
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && awvalid && !awready |=> awvalid && $stable(
      awid
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && wvalid && !wready |=> wvalid && $stable(
      {wlast, wstrb}
  ));

  // WRITE BEATS AGAINST ADDRESSES
  // The write engine offers an address together with a data beat, so either
  // may be taken first. A retire slot's single beat can go one burst ahead of
  // its address, and a tag's address can be taken before the last beat of
  // its record, so bursts opened by an address lead bursts closed by a last
  // beat by at most two and trail them by at most one.
  logic signed [2:0] w_skew_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_skew_q <= '0;
    end else begin
      w_skew_q <= w_skew_q + 3'(awvalid && awready) - 3'(wvalid && wready && wlast);
    end
  end

  a_w_skew :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    w_skew_q >= -3'sd1 && w_skew_q <= 3'sd2);

  // PIN COUNTS
  // Pins are counted here from the pipeline's outcomes: an install takes its
  // head packet's pin, a hit or a reset command takes one, and a TCP write
  // with unpin or a pin release gives one back two cycles after selection.
  // Every count written to the meta array must match, a release never finds
  // the count at zero, and a pinned entry is never filled, retired or
  // retagged.
  logic [CACHE_ENTRIES-1:0]            pins_valid;
  logic [CACHE_ENTRIES-1:0][PIN_W-1:0] pins;
  way_tag_t [CACHE_ENTRIES-1:0]        pins_tag;
  logic [1:0]                          unpin_flight;
  logic [1:0][ENTRY_W-1:0]             unpin_flight_entry;
  logic [1:0]                          pinned_flight;
  logic                                pin_take;
  logic                                pin_install;
  logic                                pin_give;
  logic [ENTRY_W-1:0]                  pin_give_entry;
  logic [WAYS-1:0]                     pin_count_bad;
  logic [WAYS-1:0]                     pin_tag_moved;

  assign pin_install = out_valid && out_fill;
  assign pin_take    = out_valid && !out_fill && out_read_ctx &&
                       (out_status != LK_REENTRY) && !pinned_flight[1];
  assign pin_give       = unpin_flight[1];
  assign pin_give_entry = unpin_flight_entry[1];

  function automatic logic [PIN_W-1:0] pins_after(input logic [ENTRY_W-1:0] entry);
    logic [PIN_W-1:0] count;
    count = pins[entry];
    if (pin_install && (out_entry == entry)) begin
      return PIN_W'(1);
    end
    if (pin_take && (out_entry == entry)) begin
      count = count + PIN_W'(1);
    end
    if (pin_give && (pin_give_entry == entry)) begin
      count = count - PIN_W'(1);
    end
    return count;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unpin_flight  <= '0;
      pinned_flight <= '0;
      pins_valid    <= '0;
    end else begin
      unpin_flight          <= {unpin_flight[0], sel_unpin};
      unpin_flight_entry[1] <= unpin_flight_entry[0];
      unpin_flight_entry[0] <= sel_unpin_entry;
      pinned_flight         <= {pinned_flight[0], sel_pinned};
      if (pin_install) begin
        pins_valid[out_entry] <= 1'b1;
        pins_tag[out_entry]   <= array_tag_wdata.way[out_entry[1:0]];
      end
      if (retire_en) begin
        pins_valid[{retire_set, retire_way}] <= 1'b0;
      end
      if (clear_inval) begin
        pins_valid <= '0;
      end
    end
    if (pin_install) begin
      pins[out_entry] <= PIN_W'(1);
    end
    if (pin_take && !pin_install) begin
      pins[out_entry] <= pins_after(out_entry);
    end
    if (pin_give && !(pin_install && (out_entry == pin_give_entry)) &&
        !(pin_take && (out_entry == pin_give_entry))) begin
      pins[pin_give_entry] <= pins_after(pin_give_entry);
    end
  end

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      pin_count_bad[w] = meta_we && pins_valid[{array_waddr, 2'(w)}] &&
          !(pin_install && (out_entry == {array_waddr, 2'(w)})) &&
          (meta_wdata.way[w].pin != pins_after({array_waddr, 2'(w)}));
      pin_tag_moved[w] = tag_wr && pins_valid[{array_waddr, 2'(w)}] &&
          (pins[{array_waddr, 2'(w)}] != '0) &&
          (array_tag_wdata.way[w] != pins_tag[{array_waddr, 2'(w)}]);
    end
  end

  a_pin_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pin_give |-> pins_valid[pin_give_entry] && (pins[pin_give_entry] != '0));

  a_pin_count_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pin_count_bad == '0);

  a_pin_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pin_install |-> !pins_valid[out_entry] || (pins[out_entry] == '0));

  a_pin_not_retired :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    retire_en |-> !pins_valid[{retire_set, retire_way}] || (pins[{retire_set, retire_way}] == '0));

  a_pin_tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pin_tag_moved == '0);

  // MISS BOUND
  // From the decoded last beat of a matching record read (two cycles after
  // the beat), or of the end table read that follows it, the MSHR asks for
  // its install in the next cycle, and it is free 8 + N cycles after the
  // beat, N being the packets parked on it, plus one cycle for every cycle in
  // which it asked the set pipeline and was not served, and the cycles of
  // every install that found no victim.
  localparam int MISS_AGE_W = 16;

  logic                                  miss_rec_done;
  logic [MSHRS-1:0]                      miss_open;
  logic [MSHRS-1:0][MISS_AGE_W-1:0]      miss_age;
  logic [MSHRS-1:0][MISS_AGE_W-1:0]      miss_parked;
  logic [MSHRS-1:0][MISS_AGE_W-1:0]      miss_unserved;
  logic [MSHRS-1:0]                      miss_late;
  logic [MSHRS-1:0][1:0]                 miss_installing;  // install granted one or two cycles ago
  logic [MSHRS-1:0]                      miss_victim_wait;
  logic [MSHRS-1:0]                      miss_busy;

  assign miss_rec_done = miss_done_valid && !miss_table_error &&
                         ((miss_record[miss_done_idx] && miss_done_ok && !miss_done_table) ||
                          (miss_ends[miss_done_idx] && !miss_done_error));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_installing  <= '0;
      miss_victim_wait <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        miss_installing[m] <= {miss_installing[m][0],
                               miss_tags.install_grant && (miss_inst_idx == MSHR_W'(m))};
        if (miss_tags.install_done && !miss_tags.install_ok &&
            (miss_tags.install_mshr == MSHR_W'(m))) begin
          miss_victim_wait[m] <= 1'b1;
        end else if (miss_inst_req[m] || !mshr_valid[m]) begin
          miss_victim_wait[m] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      miss_busy[m] = mshr_walk[m] || miss_inst_req[m] || (|miss_installing[m]) ||
                     miss_victim_wait[m];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_open <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (miss_rec_done && (miss_done_idx == MSHR_W'(m))) begin
          miss_open[m]     <= 1'b1;
          miss_age[m]      <= MISS_AGE_W'(3);
          miss_parked[m]   <= MISS_AGE_W'(miss_count[m]) +
                              MISS_AGE_W'(miss_tags.park_en && !miss_tags.park_ovf &&
                                          (miss_tags.park_mshr == MSHR_W'(m)));
          miss_unserved[m] <= '0;
        end else if (miss_open[m]) begin
          miss_age[m] <= miss_age[m] + MISS_AGE_W'(1);
          if (miss_tags.park_en && !miss_tags.park_ovf && (miss_tags.park_mshr == MSHR_W'(m))) begin
            miss_parked[m] <= miss_parked[m] + MISS_AGE_W'(1);
          end
          // An install that found no victim adds its own three cycles
          // (grant and two in the set pipeline) to those it waits.
          if (miss_tags.install_done && !miss_tags.install_ok &&
              (miss_tags.install_mshr == MSHR_W'(m))) begin
            miss_unserved[m] <= miss_unserved[m] + MISS_AGE_W'(3);
          end else if ((miss_inst_req[m] &&
                        !(miss_tags.install_grant && (miss_inst_idx == MSHR_W'(m)))) ||
                       (miss_walk_req[m] && !(miss_tags.replay_grant && !miss_ovf_walk &&
                                              (miss_walk_idx == MSHR_W'(m)))) ||
                       miss_victim_wait[m]) begin
            miss_unserved[m] <= miss_unserved[m] + MISS_AGE_W'(1);
          end
          if (!mshr_valid[m] || mshr_failed[m] || !miss_busy[m] ||
              (miss_tags.replay_repark && !miss_tags.replay_ovf &&
               (miss_tags.replay_mshr == MSHR_W'(m)))) begin
            miss_open[m] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      miss_late[m] = miss_open[m] && !mshr_valid[m] &&
          (miss_age[m] > MISS_AGE_W'(8) + miss_parked[m] + miss_unserved[m]);
    end
  end

  a_miss_install :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && miss_rec_done |=> miss_inst_req[$past(
      miss_done_idx
  )]);

  a_miss_walk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && miss_open[miss_tags.install_mshr] && miss_tags.install_done &&
    miss_tags.install_ok |=> mshr_walk[$past(
      miss_tags.install_mshr
  )]);

  a_miss_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) miss_late == '0);

endmodule

bind ndp_flow ndp_flow_chk u_flow_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pin_op         (u_tags.stage2.op == ndp_flow_pkg::OP_PIN_REL ||
                   (u_tags.stage2.op == ndp_flow_pkg::OP_TCP_WR && u_tags.stage2.tcp.unpin)),
    .pin_count(u_tags.stage2_meta.way[u_tags.stage2.way].pin),
    .install_take(u_tags.install_take),
    .victim_pin(u_tags.stage2_meta.way[u_tags.victim].pin),
    .victim_valid(u_tags.victim_valid),
    .set_valid(u_tags.set_valid),
    .victim(u_tags.victim),
    .set_tag(u_tags.stage2_tag),
    .set_match(u_tags.stage2_match),
    .set_key(u_tags.stage2.desc.key),
    .install_key(u_tags.stage2_install_key),
    .pinned_replay(u_tags.stage2.op == ndp_flow_pkg::OP_REPLAY && u_tags.stage2.replay.pinned),
    .hit_op         (u_tags.stage2.op == ndp_flow_pkg::OP_NEW ||
                   u_tags.stage2.op == ndp_flow_pkg::OP_REPLAY),
    .hit_vec(u_tags.hit_vec),
    .cmd_valid(cmd_valid),
    .cmd_ready(u_store.cmd_ready),
    .query_push(u_store.query_push),
    .query_ready(u_store.query_ready),
    .answer_valid(ends_rsp_valid),
    .answer_ready(u_store.answer_ready),
    .park_en(tags_out.park_en),
    .park_new(tags_out.park_new),
    .park_free_valid(mshr_view.park_free_valid),
    .tag_read       (u_tags.stage2.op inside {ndp_flow_pkg::OP_REPLAY, ndp_flow_pkg::OP_INSTALL,
                                            ndp_flow_pkg::OP_RESET, ndp_flow_pkg::OP_NEW,
                                            ndp_flow_pkg::OP_SWEEP}),
    .stage2_set(u_tags.stage2.set),
    .set_dirty(u_tags.set_dirty),
    .bits_held({u_tags.u_arrays.valid_q[u_tags.stage2.set],
                u_tags.u_arrays.dirty_q[u_tags.stage2.set]}),
    .bits_pending(u_tags.u_arrays.update_q),
    .tag_we(u_tags.tag_we),
    .tag_wdata(u_tags.tag_wdata),
    .new_hit(u_tags.stage2.op == ndp_flow_pkg::OP_NEW && u_tags.cmd_valid),
    .new_hit_entry(u_tags.cmd.entry),
    .install_entry({u_tags.stage2.set, u_tags.victim}),
    .install_mshr(u_tags.stage2.install.mshr),
    .install_bucket(u_tags.stage2.install.bucket),
    .install_dway(u_tags.stage2.install.dway),
    .install_merge(u_tags.stage2.install.kind == ndp_flow_pkg::FILL_MERGE),
    .merge_held(u_wb.hold_q[u_tags.stage2.install.wb_slot]),
    .swept_cached(u_tags.sweep_go && u_tags.stage2.install.cached),
    .swept_pin(u_tags.stage2_meta.way[u_tags.sweep_way].pin),
    .swept_mark(u_tags.sweep_mark),
    .swept_found(|u_tags.u_victim.sweep_match),
    .swept_state(u_tags.stage2_meta.way[u_tags.sweep_way].state),
    .swept_seen(u_tags.stage2_meta.way[u_tags.sweep_way].last_seen),
    .swept_marked(u_tags.stage2_meta.way[u_tags.sweep_way].mark),
    .swept_entry({u_tags.stage2.set, u_tags.sweep_way}),
    .swept_marking(u_tags.stage2.install.marking),
    .sweep_now(u_tags.now),
    .sweep_timeouts(u_tags.timeouts),
    .free_decided(u_tags.sweep_free),
    .free_valid(sweep_free_valid),
    .free_entry(sweep_free_entry),
    .mark_write(wb_alloc.mark),
    .pin_cells_op(u_tags.stage2.op == ndp_flow_pkg::OP_PIN_REL),
    .cells_count(u_tags.stage2_meta.way[u_tags.stage2.way].cells),
    .cells_sub(u_tags.stage2.pin.cells_sub),
    .replay_offered (u_tags.from_mshr.replay_valid && u_tags.sel_producer && !u_tags.tcp_valid &&
                   !u_tags.pin_valid && !u_tags.u_issue.new_first),
    .replay_grant(u_tags.replay_grant),
    .list_pop(u_tags.replay_grant && u_tags.from_mshr.replay_req.overflow),
    .list_pop_slot(u_tags.from_mshr.replay_req.slot),
    .tcp_wr_valid(tcp_wr.valid),
    .pin_rel_valid(pin_rel.valid),
    .pin_rel_ready(pin_rel.ready),
    .alloc_en(tags_out.alloc_en),
    .alloc_bucket(tags_out.alloc_bucket),
    .mshr_valid(mshr_view.valid),
    .mshr_bucket(mshr_view.bucket),
    .mshr_free_valid(mshr_view.free_valid),
    .mshr_walk(mshr_view.walk),
    .mshr_moving(u_mshr.mshr_walk | u_mshr.inst_req | u_mshr.ar_req),
    .res_valid(u_mshr.res2_valid),
    .res_idx(u_mshr.res2_idx),
    .mshr_failed(u_mshr.mshr_failed),
    .read_error(read_error),
    .read_error_idx(u_mshr.done_idx),
    .wb_alloc_en(wb_alloc_en),
    .wb_alloc_bucket(wb_alloc.bucket),
    .wb_alloc_dway(wb_alloc.dway),
    .wb_busy(wb_view.pending),
    .wb_bucket(u_wb.slot_bucket_q),
    .wb_dway(u_wb.slot_dway_q),
    .bucket_base(cfg.bucket_base),
    .lookup_valid(lookup.valid),
    .lookup_ready(lookup.ready),
    .lookup_data(lookup.data),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid(axi.arid),
    .araddr(axi.araddr),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid(axi.awid),
    .aw_line(axi.awaddr[ndp_pkg::AXI_ADDR_W-1:7]),
    .aw_ends(u_wb.aw_ends),
    .awlen(axi.awlen),
    .wvalid(axi.wvalid),
    .wready(axi.wready),
    .wlast(axi.wlast),
    .wstrb(axi.wstrb),
    .rvalid(axi.rvalid),
    .rready(axi.rready),
    .rlast(axi.rlast),
    .rid(axi.rid),
    .bvalid(axi.bvalid),
    .bready(axi.bready),
    .bid(axi.bid),
    .sel_unpin      ((u_tags.tcp_valid && u_tags.tcp_data.unpin) ||
                     (!u_tags.tcp_valid && u_tags.pin_valid && u_tags.pin_ready)),
    .sel_unpin_entry(u_tags.tcp_valid ? u_tags.tcp_data.entry : u_tags.pin_data.entry),
    .sel_pinned     (u_tags.to_mshr.replay_grant && u_tags.from_mshr.replay_req.pinned),
    .out_valid      (u_tags.cmd_valid),
    .out_fill       (u_tags.cmd.fill),
    .out_read_ctx   (u_tags.cmd.read_ctx),
    .out_status     (u_tags.cmd.status),
    .out_entry      (u_tags.cmd.entry),
    .meta_we        (u_tags.u_arrays.meta_we),
    .tag_wr         (u_tags.u_arrays.tag_we),
    .array_waddr    (u_tags.u_arrays.waddr),
    .meta_wdata     (u_tags.u_arrays.meta_wdata),
    .array_tag_wdata(u_tags.u_arrays.tag_wdata),
    .retire_en      (u_tags.u_arrays.retire_en),
    .retire_set     (u_tags.u_arrays.retire_set),
    .retire_way     (u_tags.u_arrays.retire_way),
    .clear_inval    (u_tags.u_arrays.clear),
    .miss_done_valid (u_mshr.done_valid),
    .miss_done_idx   (u_mshr.done_idx),
    .miss_done_ok    (u_mshr.done_match && !u_mshr.done_error),
    .miss_done_table (u_mshr.done_table),
    .miss_done_error (u_mshr.done_error),
    .miss_record     (u_mshr.mshr_record),
    .miss_ends       (u_mshr.mshr_ends),
    .miss_table_error(u_mshr.table_error),
    .miss_inst_req   (u_mshr.inst_req),
    .miss_walk_req   (u_mshr.walk_req),
    .miss_inst_idx   (u_mshr.inst_idx),
    .miss_walk_idx   (u_mshr.walk_idx),
    .miss_ovf_walk   (u_mshr.ovf_walk),
    .miss_count      (u_mshr.count_q),
    .miss_tags       (tags_out)
);
