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

  // SET PIPELINE OPERATIONS
  typedef enum logic [2:0] {
    OP_NONE    = 3'd0,
    OP_TCP_WR  = 3'd1,
    OP_PIN_REL = 3'd2,
    OP_REPLAY  = 3'd3,
    OP_INSTALL = 3'd4,
    OP_RESET   = 3'd5,
    OP_NEW     = 3'd6,
    OP_REENTRY = 3'd7
  } op_e;

  typedef enum logic [1:0] {
    FILL_FOUND  = 2'd0,
    FILL_NEW    = 2'd1,
    FILL_PICKUP = 2'd2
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
    fill_kind_e          kind;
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

  // RECORD STORE COMMAND
  typedef struct packed {
    logic                  fill;
    desc_t                 desc;
    lk_status_e            status;
    reason_e               reason;
    logic [ENTRY_W-1:0]    entry;
    logic [FLOW_ID_W-1:0]  flow_id;
    flow_state_e           state;     // installed state of a fill
    logic                  sole_pin;
    logic [CELL_CNT_W-1:0] cells;
    logic                  read_ctx;
    logic                  wb_en;
    logic [WB_W-1:0]       wb_slot;
    logic [MSHR_W-1:0]     mshr;
    fill_kind_e            kind;
  } cmd_t;

  // WRITE-BACK ALLOCATION
  typedef struct packed {
    logic [BUCKET_W-1:0]   bucket;
    logic [1:0]            dway;
    bucket_tag_t           tag;
    logic [REST_KEY_W-1:0] key_rest;
  } wb_alloc_t;

  function automatic bucket_tag_t make_tag(input logic [TAG_KEY_W-1:0] key,
                                           input flow_state_e state,
                                           input logic [TIME_W-1:0] last_seen);
    bucket_tag_t tag;
    tag           = '0;
    tag.key       = key;
    tag.last_seen = last_seen;
    tag.state     = state;
    return tag;
  endfunction

  function automatic logic [1:0] plru_victim(input logic [2:0] plru);
    return plru[0] ? {1'b1, plru[2]} : {1'b0, plru[1]};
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

endpackage
