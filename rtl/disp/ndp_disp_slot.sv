// Service of one direction on one engine, from dispatch to release.
module ndp_disp_slot
  import ndp_pkg::*;
  import ndp_disp_pkg::*;
#(
    parameter int SLOT = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] quantum,

    // START OF SERVICE
    output logic             idle,
    input  logic             start,
    input  logic [DIR_W-1:0] start_dir,
    output logic [DIR_W-1:0] dir_index,

    // QUEUE STATE
    output logic                q_req_valid,
    output qreq_t               q_req,
    input  logic                q_grant,
    input  logic                q_rsp_valid,
    input  logic  [COUNT_W-1:0] q_rsp_count,
    input  logic  [ CELL_W-1:0] q_rsp_head,

    // PACKET TABLE READ
    output logic              rd_req_valid,
    output logic [CELL_W-1:0] rd_req_handle,
    input  logic              rd_grant,
    input  logic              rd_rsp_valid,
    input  job_t              rd_rsp_job,
    input  logic [CELL_W-1:0] rd_rsp_next,

    // SCAN PART LOAD AND STORE
    output logic      ld_req_valid,
    input  logic      ld_grant,
    input  logic      ld_rsp_valid,
    input  scan_dir_t ld_rsp_data,
    output logic      st_req_valid,
    input  logic      st_grant,
    input  logic      st_done,

    // ENGINE
    output logic     cmd_valid,
    output eng_cmd_t cmd,
    input  logic     cmd_ready,
    input  logic     done_valid,
    output logic     done_ready,
    input  logic     release_dir
);

  typedef enum logic [2:0] {
    SL_IDLE,
    SL_FETCH,
    SL_EVAL,
    SL_SEND,
    SL_HEAD,
    SL_DONE,
    SL_STORE,
    SL_REL
  } slot_state_e;

  slot_state_e               state;
  logic                      pseudo;
  logic                      first;
  logic        [ CELL_W-1:0] handle;
  logic        [ CELL_W-1:0] next;
  logic        [COUNT_W-1:0] left;  // packets queued after this job
  logic        [BYTES_W-1:0] bytes;  // payload sent this period
  logic        [BYTES_W-1:0] bytes_next;
  job_t                      job;
  scan_dir_t                 ctx;
  logic                      last;
  logic                      released;

  // FETCH PROGRESS
  logic                      deq_pend;
  logic                      deq_wait;
  logic                      rd_pend;
  logic                      rd_wait;
  logic                      ld_pend;
  logic                      ld_wait;
  logic                      fetched;

  assign fetched    = !(deq_pend || deq_wait || rd_pend || rd_wait || ld_pend || ld_wait);

  assign idle       = (state == SL_IDLE);
  assign bytes_next = bytes + BYTES_W'(job.pay_len);

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= SL_IDLE;
      deq_pend   <= 1'b0;
      deq_wait   <= 1'b0;
      rd_pend    <= 1'b0;
      rd_wait    <= 1'b0;
      ld_pend    <= 1'b0;
      ld_wait    <= 1'b0;
      released   <= 1'b0;
      done_ready <= 1'b0;
    end else begin
      done_ready <= 1'b0;
      if (release_dir) begin
        released <= 1'b1;
      end

      if (q_grant && deq_pend) begin
        deq_pend <= 1'b0;
        deq_wait <= 1'b1;
      end
      // The table read waits for the DEQ, so that the link written by any
      // enqueue counted in that DEQ is already in the packet table.
      if (q_rsp_valid) begin
        deq_wait <= 1'b0;
        rd_pend  <= 1'b1;
      end
      if (rd_grant) begin
        rd_pend <= 1'b0;
        rd_wait <= 1'b1;
      end
      if (rd_rsp_valid) begin
        rd_wait <= 1'b0;
      end
      if (ld_grant) begin
        ld_pend <= 1'b0;
        ld_wait <= 1'b1;
      end
      if (ld_rsp_valid) begin
        ld_wait <= 1'b0;
      end

      unique case (state)
        SL_IDLE: begin
          if (start) begin
            state    <= SL_FETCH;
            deq_pend <= 1'b1;
            ld_pend  <= !is_pseudo(start_dir);
          end
        end
        SL_FETCH: begin
          if (fetched) begin
            state <= SL_EVAL;
          end
        end
        SL_EVAL: begin
          state <= SL_SEND;
        end
        SL_SEND: begin
          if (cmd_ready) begin
            if (!last) begin
              state    <= SL_FETCH;
              deq_pend <= 1'b1;
            end else if (left != '0) begin
              state <= SL_HEAD;
            end else begin
              state <= SL_DONE;
            end
          end
        end
        SL_HEAD: begin
          if (q_grant) begin
            state <= SL_DONE;
          end
        end
        SL_DONE: begin
          if (done_valid) begin
            if (pseudo) begin
              state      <= SL_REL;
              done_ready <= 1'b1;
            end else if (st_grant) begin
              state <= SL_STORE;
            end
          end
        end
        SL_STORE: begin
          if (st_done) begin
            state      <= SL_REL;
            done_ready <= 1'b1;
          end
        end
        SL_REL: begin
          if (q_grant) begin
            state    <= SL_IDLE;
            released <= 1'b0;
          end
        end
        default: begin
          state <= SL_IDLE;
        end
      endcase
    end
  end

  // SERVICE RECORD
  always_ff @(posedge clk) begin
    if (state == SL_IDLE && start) begin
      dir_index <= start_dir;
      pseudo    <= is_pseudo(start_dir);
      first     <= 1'b1;
      bytes     <= '0;
    end
    if (q_rsp_valid) begin
      left <= q_rsp_count - COUNT_W'(1);
      if (first) begin
        handle <= q_rsp_head;
      end
    end
    if (rd_rsp_valid) begin
      job  <= rd_rsp_job;
      next <= rd_rsp_next;
    end
    if (ld_rsp_valid) begin
      ctx <= ld_rsp_data;
    end
    if (state == SL_EVAL) begin
      bytes <= bytes_next;
      last  <= (left == '0) || (bytes_next >= BYTES_W'(quantum));
      if (first && pseudo) begin
        ctx <= '0;
      end
    end
    if (state == SL_SEND && cmd_ready && !last) begin
      first  <= 1'b0;
      handle <= next;
    end
  end

  // REQUESTS
  always_comb begin
    q_req           = '0;
    q_req.dir_index = dir_index;
    q_req.slot      = SLOT_W'(SLOT);
    q_req.first     = first;
    q_req.handle    = next;
    q_req_valid     = 1'b0;
    if (state == SL_FETCH && deq_pend) begin
      q_req_valid = 1'b1;
      q_req.op    = QOP_DEQ;
    end else if (state == SL_HEAD) begin
      q_req_valid = 1'b1;
      q_req.op    = QOP_HEAD;
    end else if (state == SL_REL && released) begin
      q_req_valid = 1'b1;
      q_req.op    = QOP_REL;
    end
  end

  assign rd_req_valid = (state == SL_FETCH) && rd_pend;
  assign rd_req_handle = handle;
  assign ld_req_valid = (state == SL_FETCH) && ld_pend;
  assign st_req_valid = (state == SL_DONE) && done_valid && !pseudo;

  // ENGINE COMMAND
  assign cmd_valid = (state == SL_SEND);

  always_comb begin
    cmd       = '0;
    cmd.job   = job;
    cmd.start = first;
    cmd.ctx   = ctx;
    cmd.last  = last;
  end

endmodule
