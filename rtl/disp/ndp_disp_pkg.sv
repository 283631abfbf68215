// Direction numbering and queue operations of the dispatcher.
package ndp_disp_pkg;

  import ndp_pkg::*;

  // DIRECTIONS
  // Tracked directions are {entry, dir}; the pseudo-directions follow them.
  localparam int TRACKED_DIRS = 2 * CACHE_ENTRIES;
  localparam int DIRS = TRACKED_DIRS + PSEUDO_DIRS;
  localparam int DIR_W = $clog2(DIRS);
  localparam int PSEUDO_W = $clog2(PSEUDO_DIRS);
  localparam int COUNT_W = CELL_W + 1;  // packets queued on one direction
  localparam int SLOT_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam int BYTES_W = 17;  // quantum plus one frame

  // QUEUE STATE WORDS
  // Count and flags of eight directions share a word, so the reset sweep
  // takes DIRS / 8 cycles.
  localparam int LANES = 8;
  localparam int LANE_W = $clog2(LANES);
  localparam int WORDS = DIRS / LANES;
  localparam int WORD_ADDR_W = DIR_W - LANE_W;

  typedef struct packed {
    logic               queued;      // in the ready FIFO
    logic               in_service;  // held by an engine
    logic [COUNT_W-1:0] count;
  } lane_t;

  localparam int LANE_BITS = $bits(lane_t);

  // QUEUE OPERATIONS
  typedef enum logic [1:0] {
    QOP_ENQ  = 2'd0,  // append a job
    QOP_DEQ  = 2'd1,  // take the head for an engine
    QOP_HEAD = 2'd2,  // set the head after a period cut by the quantum
    QOP_REL  = 2'd3   // engine gave the direction back
  } qop_e;

  typedef struct packed {
    qop_e              op;
    logic [DIR_W-1:0]  dir_index;
    logic [CELL_W-1:0] handle;
    logic              first;      // first DEQ of a service period
    logic [SLOT_W-1:0] slot;
  } qreq_t;

  // PACKET TABLE WRITES OF ONE ENQUEUE
  typedef struct packed {
    job_t              job;
    logic              link;  // old tail gets next = job.handle
    logic [CELL_W-1:0] tail;
  } enq_wr_t;

  function automatic logic [DIR_W-1:0] job_dir_index(
      input logic pseudo, input logic [ENTRY_W-1:0] entry, input logic dir);
    if (pseudo) begin
      return DIR_W'(TRACKED_DIRS) + DIR_W'(entry[PSEUDO_W-1:0]);
    end
    return {1'b0, entry, dir};
  endfunction

  // OUT-OF-ORDER TABLE
  localparam int OOO_DIR_W = $clog2(OOO_DIRS);
  localparam int OOO_SEG_W = $clog2(OOO_SEGS);
  localparam int OOO_COUNT_W = OOO_SEG_W + 1;
  localparam int OOO_SPAN_W = LEN_W + 1;
  localparam int OOO_POOL_W = $clog2(OOO_POOL_CELLS + 1);

  // one held segment; span is its length with FIN, at least 1 (a bare RST)
  typedef struct packed {
    logic [31:0]              seq;
    logic [OOO_SPAN_W-1:0]    span;
    logic [CELL_W-1:0]        handle;
    logic [FRAME_CELLS_W-1:0] cells;
  } held_t;

  function automatic logic is_pseudo(input logic [DIR_W-1:0] dir_index);
    return dir_index >= DIR_W'(TRACKED_DIRS);
  endfunction

endpackage
