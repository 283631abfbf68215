// Per-direction queue state: head, tail, count and flags, one operation a cycle.
module ndp_disp_queue
  import ndp_pkg::*;
  import ndp_disp_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // OPERATION, taken whenever valid and init_done, three stages ahead of
    // its array writes
    input logic  req_valid,
    input qreq_t req,
    input job_t  req_job,

    // DEQ RESPONSE
    output logic               rsp_valid,
    output logic [ SLOT_W-1:0] rsp_slot,
    output logic [COUNT_W-1:0] rsp_count,  // before the DEQ
    output logic [ CELL_W-1:0] rsp_head,

    // READY FIFO PUSH
    output logic             ready_push,
    output logic [DIR_W-1:0] ready_dir,

    // PACKET TABLE WRITES
    output logic    enq_push,
    output enq_wr_t enq_wr,

    // DIRECTION TO WAIT ON ITS PSEUDO-DIRECTION
    output logic                 wait_push,
    output logic  [PSEUDO_W-1:0] wait_pseudo,
    output wait_t                wait_entry
);

  // RESET SWEEP
  // Counts and flags sit in RAM without reset, so every word is cleared
  // before the first operation is taken.
  logic [WORD_ADDR_W-1:0] init_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      init_addr <= '0;
    end else if (!init_done) begin
      init_addr <= init_addr + WORD_ADDR_W'(1);
      if (init_addr == WORD_ADDR_W'(WORDS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // P0 REGISTER
  // Requests are registered ahead of the arrays, so the arbiter in front
  // drives no read address or enable of the macros.
  logic                    p0_valid;
  qreq_t                   p0_req;
  job_t                    p0_job;
  logic  [WORD_ADDR_W-1:0] p0_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p0_valid <= 1'b0;
    end else begin
      p0_valid <= req_valid && init_done;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && init_done) begin
      p0_req <= req;
      p0_job <= req_job;
    end
  end

  assign p0_word = p0_req.dir_index[DIR_W-1:LANE_W];

  // P1 REGISTER
  // The forwarding compares against the two operations ahead are made in
  // P0, to keep them out of the read-modify-write loop.
  logic              p1_valid;
  qreq_t             p1_req;
  job_t              p1_job;
  logic              p1_fwd2_word;
  logic              p1_fwd3_word;
  logic              p1_fwd2_dir;
  logic              p1_fwd3_dir;
  logic  [LANES-1:0] p1_lane_hot;
  logic              p2_valid;
  logic  [DIR_W-1:0] p2_dir;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= p0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_valid) begin
      p1_req       <= p0_req;
      p1_job       <= p0_job;
      p1_fwd2_word <= p1_valid && (p1_req.dir_index[DIR_W-1:LANE_W] == p0_word);
      p1_fwd3_word <= p2_valid && (p2_dir[DIR_W-1:LANE_W] == p0_word);
      p1_fwd2_dir  <= p1_valid && (p1_req.dir_index == p0_req.dir_index);
      p1_fwd3_dir  <= p2_valid && (p2_dir == p0_req.dir_index);
      p1_lane_hot  <= LANES'(1) << p0_req.dir_index[LANE_W-1:0];
    end
  end

  // ARRAYS
  logic                                   word_we;
  logic  [WORD_ADDR_W-1:0]                word_waddr;
  logic  [      LANES-1:0][LANE_BITS-1:0] word_wdata;
  logic  [      LANES-1:0][LANE_BITS-1:0] word_rdata;
  logic  [     CELL_W-1:0]                head_rdata;
  logic  [     CELL_W-1:0]                tail_rdata;

  logic  [     SLOT_W-1:0]                p2_slot;
  logic  [      LANES-1:0][LANE_BITS-1:0] p2_word;
  lane_t                                  p2_lane;
  logic                                   p2_head_we;
  logic  [     CELL_W-1:0]                p2_head;
  logic                                   p2_tail_we;
  logic  [     CELL_W-1:0]                p2_tail;

  assign word_we    = !init_done || p2_valid;
  assign word_waddr = init_done ? p2_dir[DIR_W-1:LANE_W] : init_addr;
  assign word_wdata = init_done ? p2_word : '0;

  ndp_ram_1r1w #(
      .WIDTH(LANES * LANE_BITS),
      .DEPTH(WORDS)
  ) u_word_ram (
      .clk  (clk),
      .we   (word_we),
      .waddr(word_waddr),
      .wdata(word_wdata),
      .re   (p0_valid),
      .raddr(p0_word),
      .rdata(word_rdata)
  );

  ndp_ram_1r1w #(
      .WIDTH(CELL_W),
      .DEPTH(DIRS)
  ) u_head_ram (
      .clk  (clk),
      .we   (p2_valid && p2_head_we),
      .waddr(p2_dir),
      .wdata(p2_head),
      .re   (p0_valid),
      .raddr(p0_req.dir_index),
      .rdata(head_rdata)
  );

  ndp_ram_1r1w #(
      .WIDTH(CELL_W),
      .DEPTH(DIRS)
  ) u_tail_ram (
      .clk  (clk),
      .we   (p2_valid && p2_tail_we),
      .waddr(p2_dir),
      .wdata(p2_tail),
      .re   (p0_valid),
      .raddr(p0_req.dir_index),
      .rdata(tail_rdata)
  );

  // P1 BYPASS
  // A read misses the writes of the two operations ahead of it, so their
  // results are taken from the P2 and P3 registers instead. The lane of the
  // same direction comes from its own register, which keeps the lane select
  // out of the loop through P2.
  logic  [ LANES-1:0][LANE_BITS-1:0] p3_word;
  lane_t                             p3_lane;
  logic                              p3_head_we;
  logic  [CELL_W-1:0]                p3_head;
  logic                              p3_tail_we;
  logic  [CELL_W-1:0]                p3_tail;

  logic  [ LANES-1:0][LANE_BITS-1:0] cur_word;
  logic  [CELL_W-1:0]                cur_head;
  logic  [CELL_W-1:0]                cur_tail;
  lane_t                             lane;

  always_comb begin
    cur_word = word_rdata;
    if (p1_fwd2_word) begin
      cur_word = p2_word;
    end else if (p1_fwd3_word) begin
      cur_word = p3_word;
    end
    lane = '0;
    for (int i = 0; i < LANES; i++) begin
      lane |= {LANE_BITS{p1_lane_hot[i]}} & cur_word[i];
    end
    if (p1_fwd2_dir) begin
      lane = p2_lane;
    end else if (p1_fwd3_dir) begin
      lane = p3_lane;
    end
    cur_head = head_rdata;
    if (p1_fwd2_dir && p2_head_we) begin
      cur_head = p2_head;
    end else if (p1_fwd3_dir && p3_head_we) begin
      cur_head = p3_head;
    end
    cur_tail = tail_rdata;
    if (p1_fwd2_dir && p2_tail_we) begin
      cur_tail = p2_tail;
    end else if (p1_fwd3_dir && p3_tail_we) begin
      cur_tail = p3_tail;
    end
  end

  // P1 UPDATE
  lane_t                             lane_next;
  logic  [ LANES-1:0][LANE_BITS-1:0] word_next;
  logic                              head_we;
  logic  [CELL_W-1:0]                head_next;
  logic                              tail_we;
  logic                              make_ready;
  logic                              make_wait;

  always_comb begin
    lane_next  = lane;
    head_we    = 1'b0;
    head_next  = p1_req.handle;
    tail_we    = 1'b0;
    make_ready = 1'b0;
    make_wait  = 1'b0;
    unique case (p1_req.op)
      QOP_ENQ: begin
        lane_next.count = lane.count + COUNT_W'(1);
        tail_we         = 1'b1;
        head_we         = (lane.count == '0);
        // Only a job that finds its queue empty waits: one queued behind
        // another job of its direction already follows that job.
        if (lane.count == '0 && p1_req.gate) begin
          lane_next.waiting = 1'b1;
          make_wait         = 1'b1;
        end else if (!lane.in_service && !lane.queued && !lane.waiting) begin
          lane_next.queued = 1'b1;
          make_ready       = 1'b1;
        end
      end
      QOP_DEQ: begin
        lane_next.count = lane.count - COUNT_W'(1);
        if (p1_req.first) begin
          lane_next.in_service = 1'b1;
          lane_next.queued     = 1'b0;
        end
      end
      QOP_HEAD: begin
        head_we = 1'b1;
      end
      QOP_REL: begin
        lane_next.in_service = 1'b0;
        if (lane.count != '0 && !lane.waiting) begin
          lane_next.queued = 1'b1;
          make_ready       = 1'b1;
        end
      end
      QOP_WAKE: begin
        lane_next.waiting = 1'b0;
        if (!lane.in_service) begin
          lane_next.queued = 1'b1;
          make_ready       = 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      word_next[i] = p1_lane_hot[i] ? lane_next : cur_word[i];
    end
  end

  // P2 REGISTER
  logic                p2_ready;
  logic                p2_wait;
  logic [PSEUDO_W-1:0] p2_pseudo;
  logic [TICKET_W-1:0] p2_ticket;
  logic                p2_deq;
  logic                p2_enq;
  logic [ COUNT_W-1:0] p2_count;
  logic [  CELL_W-1:0] p2_old_head;
  logic [  CELL_W-1:0] p2_old_tail;
  job_t                p2_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid) begin
      p2_dir      <= p1_req.dir_index;
      p2_slot     <= p1_req.slot;
      p2_word     <= word_next;
      p2_lane     <= lane_next;
      p2_head_we  <= head_we;
      p2_head     <= head_next;
      p2_tail_we  <= tail_we;
      p2_tail     <= p1_req.handle;
      p2_ready    <= make_ready;
      p2_wait     <= make_wait;
      p2_pseudo   <= p1_req.pseudo;
      p2_ticket   <= p1_req.ticket;
      p2_deq      <= (p1_req.op == QOP_DEQ);
      p2_enq      <= (p1_req.op == QOP_ENQ);
      p2_count    <= lane.count;
      p2_old_head <= cur_head;
      p2_old_tail <= cur_tail;
      p2_job      <= p1_job;
    end
  end

  // P2 OUTPUTS
  assign rsp_valid = p2_valid && p2_deq;
  assign rsp_slot = p2_slot;
  assign rsp_count = p2_count;
  assign rsp_head = p2_old_head;

  assign ready_push = p2_valid && p2_ready;
  assign ready_dir = p2_dir;

  assign enq_push = p2_valid && p2_enq;

  assign wait_push = p2_valid && p2_wait;
  assign wait_pseudo = p2_pseudo;

  always_comb begin
    wait_entry           = '0;
    wait_entry.dir_index = p2_dir[ENTRY_W:0];
    wait_entry.ticket    = p2_ticket;
  end

  always_comb begin
    enq_wr      = '0;
    enq_wr.job  = p2_job;
    enq_wr.link = (p2_count != '0);
    enq_wr.tail = p2_old_tail;
  end

  // P3 REGISTER
  always_ff @(posedge clk) begin
    if (p2_valid) begin
      p3_word    <= p2_word;
      p3_lane    <= p2_lane;
      p3_head_we <= p2_head_we;
      p3_head    <= p2_head;
      p3_tail_we <= p2_tail_we;
      p3_tail    <= p2_tail;
    end
  end

endmodule
