// Match queue and rule resolver of one engine.
module ndp_scan_resolver
  import ndp_pkg::*;
#(
    parameter int QUEUE_DEPTH   = 4,
    parameter int ACCEPT_ADDR_W = $clog2(IMG_ACCEPT_BEATS),
    parameter int MLIST_ADDR_W  = $clog2(IMG_MLIST_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // HITS FROM THE DFA LOOP
    input  logic               hit_valid,
    input  logic [STATE_W-1:0] hit_state,
    input  logic [  LEN_W-1:0] hit_offset,
    output logic               hold,        // stop stepping the loop
    output logic               idle,

    // PER-PACKET RESULT
    input  logic                           clear,
    input  logic         [           31:0] seq,          // of the packet's first byte
    output logic         [            2:0] n_match,
    output logic                           overflow,
    output match_t       [MAX_MATCHES-1:0] match,
    output rule_action_e                   strongest,
    output logic                           block_found,
    output logic         [           31:0] block_point,

    // TABLE PORTS
    output logic                     accept_re,
    output logic [ACCEPT_ADDR_W-1:0] accept_addr,
    input  logic [       DATA_W-1:0] accept_rdata,
    output logic                     mlist_re,
    output logic [ MLIST_ADDR_W-1:0] mlist_addr,
    input  logic [       DATA_W-1:0] mlist_rdata
);

  localparam int LANE_W = $clog2(DATA_W / ENTRY_BITS);
  localparam int HIT_W = STATE_W + LEN_W;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int RCOUNT_W = 5;
  localparam int ENTRY_SHIFT = $clog2(ENTRY_BITS);
  localparam logic [COUNT_W:0] QUEUE_FULL = (COUNT_W + 1)'(QUEUE_DEPTH);
  localparam logic [2:0] MATCH_SLOTS = 3'(MAX_MATCHES);
  localparam int ACCEPT_USED_W = RULE_W + RCOUNT_W;  // first index and count
  localparam int MLIST_USED_W = RULE_W + 2;  // rule and action

  typedef struct packed {
    logic [STATE_W-1:0] state;
    logic [LEN_W-1:0]   offset;
  } hit_t;

  /* verilator lint_off UNUSEDSIGNAL */  // handshake kept for the bound checker
  logic                             queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  hit_t                             queue_in;
  hit_t                             queue_out;
  logic                             queue_valid;
  logic                             queue_ready;
  logic         [      COUNT_W-1:0] queue_count;

  logic                             accept_valid;  // accept row in flight
  logic         [       LANE_W-1:0] accept_lane;
  logic         [        LEN_W-1:0] accept_offset;
  logic                             accept_advance;

  logic                             walk_valid;  // match-list entries left to read
  logic         [       RULE_W-1:0] walk_index;
  logic         [     RCOUNT_W-1:0] walk_left;
  logic         [        LEN_W-1:0] walk_offset;
  logic                             walk_free;

  logic                             entry_valid;  // match-list row in flight
  logic         [       LANE_W-1:0] entry_lane;
  logic         [        LEN_W-1:0] entry_offset;

  logic                             rule_valid;  // resolved rule to accumulate
  logic         [       RULE_W-1:0] rule_id;
  rule_action_e                     rule_action;
  logic         [        LEN_W-1:0] rule_offset;
  logic         [             31:0] job_seq;

  logic         [ACCEPT_USED_W-1:0] accept_entry;
  logic         [ MLIST_USED_W-1:0] mlist_entry;

  // MATCH QUEUE
  // The loop is held while the queue and the hit register together fill it,
  // which leaves room for every hit.
  assign queue_in.state  = hit_state;
  assign queue_in.offset = hit_offset;

  ndp_fifo #(
      .WIDTH(HIT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hit_valid),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data (queue_out),
      .count    (queue_count)
  );

  assign hold = ({1'b0, queue_count} + (COUNT_W + 1)'(hit_valid)) >= QUEUE_FULL;

  // ACCEPT READ
  assign accept_advance = !accept_valid || walk_free;
  assign queue_ready = accept_advance;
  assign accept_re = queue_valid && accept_advance;
  assign accept_addr = queue_out.state[STATE_W-1:LANE_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_valid <= 1'b0;
    end else if (accept_advance) begin
      accept_valid <= queue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_re) begin
      accept_lane   <= queue_out.state[LANE_W-1:0];
      accept_offset <= queue_out.offset;
    end
  end

  // MATCH-LIST WALK
  assign accept_entry = accept_rdata[{accept_lane, {ENTRY_SHIFT{1'b0}}}+:ACCEPT_USED_W];
  assign walk_free    = !walk_valid || (walk_left == RCOUNT_W'(1'b1));
  assign mlist_re     = walk_valid;
  assign mlist_addr   = walk_index[RULE_W-1:LANE_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid <= 1'b0;
      walk_left  <= '0;
    end else if (walk_free) begin
      walk_valid <= accept_valid && (accept_entry[RULE_W+:RCOUNT_W] != '0);
      walk_left  <= accept_entry[RULE_W+:RCOUNT_W];
    end else begin
      walk_left <= walk_left - RCOUNT_W'(1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (walk_free) begin
      walk_index  <= accept_entry[RULE_W-1:0];
      walk_offset <= accept_offset;
    end else begin
      walk_index <= walk_index + RULE_W'(1'b1);
    end
  end

  // MATCH-LIST ENTRY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= walk_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid) begin
      entry_lane   <= walk_index[LANE_W-1:0];
      entry_offset <= walk_offset;
    end
  end

  assign mlist_entry = mlist_rdata[{entry_lane, {ENTRY_SHIFT{1'b0}}}+:MLIST_USED_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rule_valid <= 1'b0;
    end else begin
      rule_valid <= entry_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid) begin
      rule_id     <= mlist_entry[RULE_W-1:0];
      rule_action <= rule_action_e'(mlist_entry[RULE_W+:2]);
      rule_offset <= entry_offset;
    end
  end

  // ACCUMULATE
  // Rules arrive in byte order and in list order within a byte. The block
  // point adds to a copy of the sequence number taken at the clear, because
  // the input comes through the engine's queue head and would leave the sum
  // no time.
  always_ff @(posedge clk) begin
    if (clear) begin
      job_seq <= seq;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      n_match     <= '0;
      overflow    <= 1'b0;
      match       <= '0;
      strongest   <= RA_ALERT;
      block_found <= 1'b0;
      block_point <= '0;
    end else if (rule_valid) begin
      if (n_match < MATCH_SLOTS) begin
        match[n_match[1:0]].rule   <= rule_id;
        match[n_match[1:0]].action <= rule_action;
        match[n_match[1:0]].offset <= rule_offset;
        n_match                    <= n_match + 3'd1;
      end else begin
        overflow <= 1'b1;
      end
      if (rule_action > strongest) begin
        strongest <= rule_action;
      end
      if (!block_found && (rule_action == RA_BLOCK || rule_action == RA_RESET)) begin
        block_found <= 1'b1;
        block_point <= job_seq + 32'(rule_offset);
      end
    end
  end

  assign idle = !hit_valid && !queue_valid && !accept_valid && !walk_valid && !entry_valid &&
                !rule_valid;

endmodule
