// Types shared by the submodules of ndp_flow.
package ndp_flow_pkg;
  import ndp_pkg::*;

  // SIZES
  localparam int WB_SLOTS = SMALL ? 4 : 8;
  localparam int WB_W = $clog2(WB_SLOTS);
  localparam int PARK_W = $clog2(PARK_DEPTH);
  localparam int TCP_W = $bits(tcp_ctx_t);
  localparam int SCAN_DIR_W = $bits(scan_dir_t);
  localparam int TAG_W = $bits(bucket_tag_t);
  localparam logic [AXI_ID_W-1:0] CLEAR_ID = AXI_ID_W'(5'h1f);

  // AGING TIMEOUTS
  typedef struct packed {
    logic [TIME_W-1:0] est;
    logic [TIME_W-1:0] syn;
    logic [TIME_W-1:0] closed;
  } timeouts_t;

  // SET PIPELINE OPERATIONS
  typedef enum logic [3:0] {
    OP_NONE    = 4'd0,
    OP_TCP_WR  = 4'd1,
    OP_PIN_REL = 4'd2,
    OP_REPLAY  = 4'd3,
    OP_INSTALL = 4'd4,
    OP_RESET   = 4'd5,
    OP_NEW     = 4'd6,
    OP_REENTRY = 4'd7,
    OP_SWEEP   = 4'd8
  } op_e;

  typedef enum logic [1:0] {
    FILL_FOUND  = 2'd0,
    FILL_NEW    = 2'd1,
    FILL_PICKUP = 2'd2,
    FILL_MERGE  = 2'd3   // record taken from the write-back buffer
  } fill_kind_e;

  // ON-CHIP TAG, fixed while the entry is valid
  typedef struct packed {
    flow_key_t           key;
    logic [BUCKET_W-1:0] bucket;
    logic [1:0]          dway;
  } way_tag_t;

  typedef struct packed {way_tag_t [WAYS-1:0] way;} set_tag_t;

  // ON-CHIP STATE AND COUNTS
  typedef struct packed {
    flow_state_e           state;
    logic [TIME_W-1:0]     last_seen;
    logic                  mark;       // age mark
    logic [PIN_W-1:0]      pin;
    logic [CELL_CNT_W-1:0] cells;
  } way_meta_t;

  typedef struct packed {
    way_meta_t [WAYS-1:0] way;
    logic [2:0]           plru;  // tree bits point at the older half
  } set_meta_t;

  // INSTALL REQUEST FROM AN MSHR
  typedef struct packed {
    logic [MSHR_W-1:0]   mshr;
    logic [BUCKET_W-1:0] bucket;
    logic [1:0]          dway;
    flow_state_e         state;
    logic [TIME_W-1:0]   last_seen;
    logic                mark;       // age mark of the filled way
    fill_kind_e          kind;
    logic [WB_W-1:0]     wb_slot;    // source of a merge
    logic                sweep;      // aging check of one way, no install
    logic                cached;     // the way is judged on chip
    logic                marking;    // the visit belongs to a marking pass
    logic                set_mark;   // a way in DRAM alone is marked, not retired
  } install_t;

  // REPLAY REQUEST FROM AN MSHR
  typedef struct packed {
    logic [MSHR_W-1:0]   mshr;
    logic [BUCKET_W-1:0] bucket;
    logic [PARK_W-1:0]   slot;
    logic                forced;    // head of a resolution without install
    logic                fresh;     // head of a new or picked-up flow
    logic                pinned;    // head of an install, pin already taken
    logic                overflow;  // from the list of misses that found no MSHR
    lk_status_e          status;
    reason_e             reason;
  } replay_t;

  // MSHR FILE TO SET PIPELINE
  typedef struct packed {
    logic [MSHRS-1:0]               valid;
    logic [MSHRS-1:0][BUCKET_W-1:0] bucket;
    logic [MSHRS-1:0]               walk;
    logic                           free_valid;
    logic [MSHR_W-1:0]              free_idx;
    logic                           park_free_valid;
    logic [PARK_W-1:0]              park_free_slot;
    logic                           ovf_busy;
    logic                           ovf_walk;
    logic                           replay_valid;
    replay_t                        replay_req;
    desc_t                          replay_desc;      // cycle after the grant
    logic                           install_valid;
    install_t                       install_req;
    flow_key_t                      install_key;      // cycle after the grant
  } mshr_view_t;

  // SET PIPELINE TO MSHR FILE
  typedef struct packed {
    logic                replay_grant;
    logic                install_grant;
    logic                park_en;        // lookup parked on a list
    logic                park_new;       // in a slot taken now
    logic                park_ovf;       // on the overflow list
    logic                alloc_en;       // and took a fresh MSHR
    logic                alloc_merge;    // whose record waits in the write-back buffer
    logic [WB_W-1:0]     alloc_slot;
    logic                alloc_sweep;    // for an aging visit of the bucket
    logic [MSHR_W-1:0]   park_mshr;
    logic [PARK_W-1:0]   park_slot;
    desc_t               park_desc;
    logic [BUCKET_W-1:0] alloc_bucket;
    logic [WAYS-1:0]     alloc_cached;
    logic                replay_done;    // replay left the pipeline
    logic                replay_repark;  // and parks again
    logic                replay_free;    // and frees its slot
    logic                replay_ovf;
    logic [MSHR_W-1:0]   replay_mshr;
    logic [PARK_W-1:0]   replay_slot;
    flow_key_t           replay_key;
    logic                replay_syn;
    logic                install_done;
    logic                install_ok;
    logic [MSHR_W-1:0]   install_mshr;
    logic                evict_en;
    logic [BUCKET_W-1:0] evict_bucket;
    logic [1:0]          evict_dway;
    logic                pin_evt;
    logic [SET_W-1:0]    pin_evt_set;
  } tags_out_t;

  // VALID AND DIRTY BITS OF A SET
  typedef struct packed {
    logic [WAYS-1:0] valid;
    logic [WAYS-1:0] dirty;
  } set_bits_t;

  // updates of the valid and dirty bits in one cycle
  typedef struct packed {
    logic               fill_en;
    logic [SET_W-1:0]   fill_set;
    logic [1:0]         fill_way;
    logic               fill_dirty;
    logic               retire_en;
    logic [SET_W-1:0]   retire_set;
    logic [1:0]         retire_way;
    logic               mark_a_en;
    logic [ENTRY_W-1:0] mark_a_entry;
    logic               mark_b_en;
    logic [ENTRY_W-1:0] mark_b_entry;
    logic               clear;
  } bits_update_t;

  // A set's bits after one cycle's updates as the registers take them. The
  // decide stage sees the same cycle's updates in another order (bits_seen),
  // and each keeps the order it has always had.
  function automatic set_bits_t bits_stored(input set_bits_t bits, input logic [SET_W-1:0] set,
                                            input bits_update_t update);
    set_bits_t next;
    next = bits;
    if (update.mark_a_en && update.mark_a_entry[ENTRY_W-1:2] == set) begin
      next.dirty[update.mark_a_entry[1:0]] = 1'b1;
    end
    if (update.mark_b_en && update.mark_b_entry[ENTRY_W-1:2] == set) begin
      next.dirty[update.mark_b_entry[1:0]] = 1'b1;
    end
    if (update.retire_en && update.retire_set == set) begin
      next.valid[update.retire_way] = 1'b0;
      next.dirty[update.retire_way] = 1'b0;
    end
    if (update.fill_en && update.fill_set == set) begin
      next.valid[update.fill_way] = 1'b1;
      next.dirty[update.fill_way] = update.fill_dirty;
    end
    if (update.clear) begin
      next = '0;
    end
    return next;
  endfunction

  function automatic set_bits_t bits_seen(input set_bits_t bits, input logic [SET_W-1:0] set,
                                          input bits_update_t update);
    set_bits_t next;
    next = bits;
    if (update.fill_en && update.fill_set == set) begin
      next.valid[update.fill_way] = 1'b1;
      next.dirty[update.fill_way] = update.fill_dirty;
    end
    if (update.retire_en && update.retire_set == set) begin
      next.valid[update.retire_way] = 1'b0;
      next.dirty[update.retire_way] = 1'b0;
    end
    if (update.mark_a_en && update.mark_a_entry[ENTRY_W-1:2] == set) begin
      next.dirty[update.mark_a_entry[1:0]] = 1'b1;
    end
    if (update.mark_b_en && update.mark_b_entry[ENTRY_W-1:2] == set) begin
      next.dirty[update.mark_b_entry[1:0]] = 1'b1;
    end
    if (update.clear) begin
      next = '0;
    end
    return next;
  endfunction

  // NEW LOOKUP WINDOW
  localparam int NEW_DEPTH = 4;
  localparam int NEW_PTR_W = 3;

  // fields of a TCP write that the set pipeline keeps
  typedef struct packed {
    flow_state_e              state;
    logic                     state_en;
    logic [FRAME_CELLS_W-1:0] cells_add;
    logic                     unpin;
  } tcp_count_t;

  // OPERATION IN A SET PIPELINE STAGE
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

  // RECORD STORE COMMAND
  typedef struct packed {
    logic                  fill;
    desc_t                 desc;
    lk_status_e            status;
    reason_e               reason;
    logic [ENTRY_W-1:0]    entry;
    logic [FLOW_ID_W-1:0]  flow_id;
    flow_state_e           state;       // installed state of a fill
    logic                  sole_pin;
    logic [CELL_CNT_W-1:0] cells;
    logic [WR_COUNT_W-1:0] wr_count;
    logic                  read_ctx;
    logic                  wb_en;       // a victim is queried and may be written back
    logic [WB_W-1:0]       wb_slot;
    logic [MSHR_W-1:0]     mshr;
    fill_kind_e            kind;
    logic [WB_W-1:0]       merge_slot;
  } cmd_t;

  // WRITE-BACK BUFFER VIEW
  typedef struct packed {
    logic [WB_SLOTS-1:0]                 pending;     // writes not yet answered
    logic [WB_SLOTS-1:0]                 retire;      // a tag write alone, freeing or marking a way
    logic [WB_SLOTS-1:0][BUCKET_W-1:0]   bucket;
    logic [WB_SLOTS-1:0][1:0]            dway;
    bucket_tag_t [WB_SLOTS-1:0]          tag;
    logic [WB_SLOTS-1:0][REST_KEY_W-1:0] key_rest;
    logic                                free_valid;
    logic [WB_W-1:0]                     free_slot;
    logic                                free_evt;
  } wb_view_t;

  // WRITE-BACK ALLOCATION
  typedef struct packed {
    logic [BUCKET_W-1:0]   bucket;
    logic [1:0]            dway;
    bucket_tag_t           tag;
    logic [REST_KEY_W-1:0] key_rest;
    logic                  dirty;     // written back whatever the victim's ends answer
    logic                  retire;    // tag write only, the way is freed
    logic                  mark;      // with retire, byte 0 of the tag alone sets the age mark
  } wb_alloc_t;

  // SEGMENT END CODES OF A RECORD
  typedef enum logic [END_CODE_W-1:0] {
    EC_AT_N  = 2'd0,   // the end is N while the direction is synchronized
    EC_NONE  = 2'd1,   // no end (3 is read the same way)
    EC_TABLE = 2'd2    // the end is in the end table
  } end_code_e;

  function automatic logic [1:0][END_CODE_W-1:0] end_codes(input tcp_ctx_t tcp,
                                                           input seg_ends_t ends);
    logic [1:0][END_CODE_W-1:0] codes;
    for (int d = 0; d < 2; d++) begin
      if (ends.valid[d] ? (tcp.dir[d].syn_seen && ends.seq[d] == tcp.dir[d].nxt)
                        : !tcp.dir[d].syn_seen) begin
        codes[d] = EC_AT_N;
      end else if (!ends.valid[d]) begin
        codes[d] = EC_NONE;
      end else begin
        codes[d] = EC_TABLE;
      end
    end
    return codes;
  endfunction

  // Ends of a filled entry. A direction without an end carries N.
  function automatic seg_ends_t fill_ends(input tcp_ctx_t tcp,
                                          input logic [1:0][END_CODE_W-1:0] codes,
                                          input logic [1:0][31:0] table_seq);
    seg_ends_t ends;
    for (int d = 0; d < 2; d++) begin
      ends.seq[d]   = tcp.dir[d].nxt;
      ends.valid[d] = 1'b0;
      if (codes[d] == EC_TABLE) begin
        ends.seq[d]   = table_seq[d];
        ends.valid[d] = 1'b1;
      end else if (codes[d] == EC_AT_N) begin
        ends.valid[d] = tcp.dir[d].syn_seen;
      end
    end
    return ends;
  endfunction

  function automatic logic table_end(input logic [1:0][END_CODE_W-1:0] codes);
    return codes[0] == EC_TABLE || codes[1] == EC_TABLE;
  endfunction

  function automatic bucket_tag_t make_tag(input logic [TAG_KEY_W-1:0] key,
                                           input flow_state_e state,
                                           input logic [TIME_W-1:0] last_seen,
                                           input logic mark);
    bucket_tag_t tag;
    tag           = '0;
    tag.key       = key;
    tag.last_seen = last_seen;
    tag.rsvd      = mark;
    tag.state     = state;
    return tag;
  endfunction

  // idle past the timeout of its state, in modulo time
  function automatic logic way_aged(input flow_state_e state, input logic [TIME_W-1:0] last_seen,
                                    input logic [TIME_W-1:0] now, input timeouts_t timeouts);
    logic [TIME_W-1:0] idle;
    logic [TIME_W-1:0] limit;
    idle = now - last_seen;
    case (state)
      FS_SYN_ONLY:    limit = timeouts.syn;
      FS_ESTABLISHED: limit = timeouts.est;
      default:        limit = timeouts.closed;
    endcase
    return idle > limit;
  endfunction

  // The tree is followed over the ways that may be chosen, so a blocked way
  // turns each choice to its sibling instead of to a fixed way.
  function automatic logic [1:0] plru_pick(input logic [2:0] plru, input logic [WAYS-1:0] allowed);
    logic half;
    logic leaf;
    half = plru[0];
    if (!allowed[{half, 1'b0}] && !allowed[{half, 1'b1}]) begin
      half = ~half;
    end
    leaf = half ? plru[2] : plru[1];
    if (!allowed[{half, leaf}]) begin
      leaf = ~leaf;
    end
    return {half, leaf};
  endfunction

  function automatic logic [2:0] plru_touch(input logic [2:0] plru, input logic [1:0] way);
    logic [2:0] next;
    next    = plru;
    next[0] = ~way[1];
    if (way[1]) begin
      next[2] = ~way[0];
    end else begin
      next[1] = ~way[0];
    end
    return next;
  endfunction

  function automatic logic [1:0] first_way(input logic [WAYS-1:0] mask);
    logic [1:0] way;
    way = 2'd0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        way = 2'(w);
      end
    end
    return way;
  endfunction

  // ROUND-ROBIN PICK OVER THE MSHRS
  // The lowest request at or above the pointer wins, else the lowest of all.
  // The scan is a prefix OR over the masked requests followed by all of
  // them, because the increment of the usual form ripples through all 32
  // requests of the large build. The pointer after the grant (the requesters
  // above it) is read off the same scan. Returns the pointer, then the grant.
  function automatic logic [2*MSHRS-1:0] rr_pick(input logic [MSHRS-1:0] req,
                                                input logic [MSHRS-1:0] mask);
    logic [2*MSHRS-1:0] both;
    logic [2*MSHRS-1:0] below;
    logic [2*MSHRS-1:0] first;
    logic [  MSHRS-1:0] after;
    both  = {req, req & mask};
    below = both << 1;
    for (int step = 1; step < 2 * MSHRS; step = step * 2) begin
      below = below | (below << step);
    end
    first = both & ~below;
    after = below[MSHRS] ? below[MSHRS-1:0] : below[2*MSHRS-1:MSHRS];
    return {after, first[MSHRS-1:0] | first[2*MSHRS-1:MSHRS]};
  endfunction

endpackage
