// One scan engine: job control, byte pipeline, DFA loop and verdicts.
module ndp_scan_engine
  import ndp_pkg::*;
#(
    parameter int JOB_DEPTH     = 4,
    parameter int BEATS         = 4,
    parameter int MATCH_DEPTH   = 4,
    parameter int ACCEPT_ADDR_W = $clog2(IMG_ACCEPT_BEATS),
    parameter int MLIST_ADDR_W  = $clog2(IMG_MLIST_BEATS)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  GEN_W-1:0] cfg_generation,
    input logic [STATE_W-1:0] cfg_start_state,
    input logic               cfg_scan_halted,

    // COMMANDS AND HAND-BACK
    input  logic      cmd_valid,
    output logic      cmd_ready,
    input  eng_cmd_t  cmd,
    output logic      done_valid,
    input  logic      done_ready,
    output scan_dir_t done_ctx,
    output logic      release_dir,

    // PAUSE
    input  logic pause,
    output logic halted,  // no table read until the pause ends
    output logic decide,

    // PACKET BUFFER READS
    output logic              rd_req_valid,
    input  logic              rd_req_ready,
    output logic [CELL_W-1:0] rd_req_cell,
    output logic [       1:0] rd_req_beat,
    input  logic              rd_rsp_valid,
    input  logic [DATA_W-1:0] rd_rsp_data,
    input  logic [CELL_W-1:0] rd_rsp_next,

    // CLASS MAP
    input logic                      cmap_load,
    input logic [255:0][CLASS_W-1:0] cmap_next,

    // TABLE PORTS
    output logic                     row_re,
    output logic [      STATE_W-1:0] row_addr,
    input  logic [       DATA_W-1:0] row_rdata,
    output logic                     accept_re,
    output logic [ACCEPT_ADDR_W-1:0] accept_addr,
    input  logic [       DATA_W-1:0] accept_rdata,
    output logic                     mlist_re,
    output logic [ MLIST_ADDR_W-1:0] mlist_addr,
    input  logic [       DATA_W-1:0] mlist_rdata,

    // VERDICTS
    output logic     out_valid,
    input  logic     out_ready,
    output verdict_t out_verdict,
    output logic     out_gen_restart  // first verdict after a generation restart
);

  localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int LANE_W = 6;
  localparam int SEL_W = CLASSES + 1;  // one-hot class select plus the load leg
  localparam int LOAD_SEL = CLASSES;
  localparam logic [JOB_COUNT_W-1:0] JOBQ_FULL = JOB_COUNT_W'(JOB_DEPTH);

  typedef enum logic [3:0] {
    CT_IDLE,
    CT_RUN,
    CT_DRAIN,
    CT_SKIP,
    CT_FINISH,
    CT_HANDOFF,
    CT_PUSH,
    CT_RELEASE,
    CT_ABANDON
  } ctl_e;

  typedef enum logic [2:0] {
    JM_SCAN,
    JM_EMPTY,
    JM_RETRANS,
    JM_BLOCK_DROP,
    JM_BLOCK_FORWARD,
    JM_NO_IMAGE
  } job_mode_e;

  typedef struct packed {
    job_t job;
    logic last;
  } queued_job_t;

  // COMMAND INTAKE
  logic                           open;  // service period in progress
  logic                           quiet;
  logic                           cmd_take;
  logic                           fetch_job_ready;
  logic                           fetch_idle;
  logic                           fetch_flush;
  queued_job_t                    jobq_in;
  queued_job_t                    head;
  logic                           jobq_valid;
  logic                           jobq_pop;
  logic                           jobq_in_ready;
  logic         [JOB_COUNT_W-1:0] jobq_count;
  logic                           next_valid;
  logic                           next_take;
  /* verilator lint_off UNUSEDSIGNAL */  // the prefetch reads only the payload fields
  queued_job_t                    next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           abandon_done;

  // DIRECTION AND JOB STATE
  ctl_e                           ctl;
  scan_dir_t                      ctx;
  job_mode_e                      job_mode;
  logic                           job_restarted;
  logic                           job_gen_restart;
  logic         [      GEN_W-1:0] job_gen;
  logic         [    STATE_W-1:0] job_start_state;
  scan_dir_t                      fresh_ctx;
  scan_dir_t                      stale_ctx;
  logic         [      GEN_W-1:0] ctx_gen;
  logic                           head_stale;
  scan_dir_t                      head_ctx;  // scan part the head job starts from
  logic                           head_pseudo;
  logic                           head_fresh;
  logic                           head_blocked;
  logic                           head_carries;  // payload or FIN
  logic                           head_no_image;
  logic                           head_flagged;
  logic                           head_scan;
  logic                           head_fetched;
  logic                           run_start;
  logic         [    STATE_W-1:0] start_state;
  logic         [    STATE_W-1:0] head_state;
  logic                           finishing;
  logic                           slot_free;
  logic                           slot_write;
  logic                           ctx_commit;
  scan_dir_t                      ctx_scanned;
  scan_dir_t                      ctx_no_image;
  verdict_t                       verdict;

  // BYTE PIPELINE
  logic                           beat_valid;
  logic                           beat_ready;
  logic         [     DATA_W-1:0] beat_data;
  logic         [     LANE_W-1:0] beat_lo;
  logic         [     LANE_W-1:0] beat_hi;
  logic                           beat_last;

  logic                           byte_valid;
  logic         [            7:0] byte_value;
  logic         [      LEN_W-1:0] byte_off;
  logic                           byte_last;
  logic         [    CLASS_W-1:0] byte_class;

  logic                           sel_valid;
  logic         [      SEL_W-1:0] sel;
  logic                           sel_load;
  logic         [            7:0] sel_byte;
  logic         [      LEN_W-1:0] sel_off;
  logic                           sel_last;
  logic         [    STATE_W-1:0] load_state;
  logic                           sel_ready;

  // DFA LOOP AND RESULTS
  logic                           step;
  logic         [ ENTRY_BITS-1:0] next_entry;
  logic         [    STATE_W-1:0] dfa_state;
  logic                           hit_valid;
  logic         [    STATE_W-1:0] hit_state;
  logic         [      LEN_W-1:0] hit_offset;
  logic                           hold;
  logic                           resolver_idle;
  logic         [            2:0] res_n_match;
  logic                           res_overflow;
  match_t       [MAX_MATCHES-1:0] res_match;
  rule_action_e                   res_strongest;
  logic                           res_block;
  logic         [           31:0] res_block_point;
  logic         [           31:0] crc;

  // RETRANSMISSION CHECK
  logic                           retrans_active;
  logic         [    STATE_W-1:0] retrans_state;
  logic                           retrans_restarted;
  logic                           retrans_pass;
  logic                           crc_restart;

  // COMMAND INTAKE
  // A new service period is taken only by a quiet engine. Commands are taken
  // during a pause too, since no job is decided until it ends. The ready is
  // built from registers alone, so it has no path from rst_n. In reset it may
  // be high, but the dispatcher resets at the same edge and neither side keeps
  // a take made then.
  assign quiet = (ctl == CT_IDLE) && !jobq_valid && fetch_idle && !out_valid;
  assign cmd_ready = (jobq_count != JOBQ_FULL) && (open || quiet);
  assign cmd_take = cmd_valid && cmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else if (cmd_take) begin
      open <= !cmd.last;
    end
  end

  assign jobq_in.job  = cmd.job;
  assign jobq_in.last = cmd.last;

  // The prefetch reads the queue through its own cursor, which an abandoned
  // job moves back to the head so that the job is fetched again.
  ndp_scan_jobs #(
      .WIDTH($bits(queued_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (cmd_take),
      .in_ready  (jobq_in_ready),
      .in_data   (jobq_in),
      .head_valid(jobq_valid),
      .head_pop  (jobq_pop),
      .head_data (head),
      .next_valid(next_valid),
      .next_take (next_take),
      .next_data (next),
      .rewind    (abandon_done),
      .count     (jobq_count)
  );

  // PREFETCH
  assign next_take = next_valid && fetch_job_ready && !fetch_flush;

  ndp_scan_fetch #(
      .BEATS(BEATS)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (fetch_flush),
      .job_valid  (next_take),
      .job_ready  (fetch_job_ready),
      .job_fetch  ((next.job.pay_len != '0) && (next.job.kind != SK_EMPTY)),
      .job_handle (next.job.handle),
      .job_pay_off(next.job.pay_off),
      .job_pay_len(next.job.pay_len),
      .req_valid  (rd_req_valid),
      .req_ready  (rd_req_ready),
      .req_cell   (rd_req_cell),
      .req_beat   (rd_req_beat),
      .rsp_valid  (rd_rsp_valid),
      .rsp_data   (rd_rsp_data),
      .rsp_next   (rd_rsp_next),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_data  (beat_data),
      .beat_lo    (beat_lo),
      .beat_hi    (beat_hi),
      .beat_last  (beat_last),
      .idle       (fetch_idle)
  );

  // JOB DECISION
  // The generation is compared as each job is decided. No job is decided
  // during a pause, so the comparison never straddles a table swap. A
  // retransmission leaves a stale direction as stored, so the restart falls
  // to the next job of another kind. A new connection replaces the scan part
  // before the blocked check, which keeps it clear of the block point of the
  // flow it replaces.
  always_comb begin
    fresh_ctx       = '0;
    fresh_ctx.point = make_point(cfg_start_state, cfg_generation, 1'b0);
    stale_ctx       = ctx;
    stale_ctx.point = make_point(cfg_start_state, cfg_generation, 1'b1);
    for (int slot = 0; slot < RECS; slot++) begin
      stale_ctx.rec[slot].cur_gen = 1'b0;
    end
  end

  assign head_pseudo = head.job.pseudo;
  assign head_fresh = !head_pseudo && head.job.fresh;
  assign ctx_gen = point_gen(ctx.point);
  assign head_stale = !head_pseudo && !head_fresh && !ctx.blocked &&
                      (head.job.kind != SK_RETRANS) && (ctx_gen != cfg_generation);
  assign head_ctx = head_fresh ? fresh_ctx : head_stale ? stale_ctx : ctx;
  assign head_blocked = !head_pseudo && head_ctx.blocked;
  assign head_flagged = !head_pseudo && !head_blocked && head.job.restart;
  assign head_fetched = (head.job.pay_len != '0) && (head.job.kind != SK_EMPTY);
  assign head_carries = (head.job.pay_len != '0) || head.job.flags[TCP_FIN];
  assign head_no_image = !head_blocked && cfg_scan_halted && (head.job.pay_len != '0);
  assign head_scan = !head_blocked && !cfg_scan_halted && head_fetched;
  assign decide = (ctl == CT_IDLE) && jobq_valid && !pause;
  assign run_start = decide && head_scan;
  assign head_state = point_state(head_ctx.point);
  assign start_state = (head.job.kind == SK_RETRANS) ? retrans_state :
                       (head.job.kind == SK_RESTART || head_flagged) ? cfg_start_state : head_state;

  // CONTROL
  // A scanned job finishes in the cycle its resolver drains, without a
  // separate finish cycle, when the verdict slot is free.
  assign finishing = (ctl == CT_FINISH) || ((ctl == CT_DRAIN) && resolver_idle);
  assign slot_free = !out_valid || out_ready;
  assign ctx_commit = finishing && (head.last || slot_free);
  assign slot_write = (finishing && !head.last && slot_free) || ((ctl == CT_PUSH) && slot_free);
  assign jobq_pop = slot_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl <= CT_IDLE;
    end else begin
      unique case (ctl)
        CT_IDLE: begin
          if (decide) begin
            if (head_scan) begin
              ctl <= CT_RUN;
            end else if (head_fetched) begin
              ctl <= CT_SKIP;
            end else begin
              ctl <= CT_FINISH;
            end
          end
        end
        CT_RUN: begin
          if (pause) begin
            ctl <= CT_ABANDON;
          end else if (step && sel_last && !sel_load) begin
            ctl <= CT_DRAIN;
          end
        end
        CT_DRAIN: begin
          if (resolver_idle) begin
            if (head.last) begin
              ctl <= CT_HANDOFF;
            end else if (slot_free) begin
              ctl <= CT_IDLE;
            end else begin
              ctl <= CT_FINISH;
            end
          end
        end
        CT_SKIP: begin
          if (beat_valid && beat_last) begin
            ctl <= CT_FINISH;
          end
        end
        CT_FINISH: begin
          if (head.last) begin
            ctl <= CT_HANDOFF;
          end else if (slot_free) begin
            ctl <= CT_IDLE;
          end
        end
        CT_HANDOFF: begin
          if (done_ready) begin
            ctl <= CT_PUSH;
          end
        end
        CT_PUSH: begin
          if (slot_free) begin
            ctl <= CT_RELEASE;
          end
        end
        CT_RELEASE: begin
          if (out_ready) begin
            ctl <= CT_IDLE;
          end
        end
        CT_ABANDON: begin
          if (abandon_done) begin
            ctl <= CT_IDLE;
          end
        end
        default: ctl <= CT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_dir <= 1'b0;
    end else begin
      release_dir <= (ctl == CT_RELEASE) && out_ready;
    end
  end

  assign done_valid   = (ctl == CT_HANDOFF);
  assign done_ctx     = ctx;

  // ABANDON
  // A pause stops the loop at a byte boundary. The job in progress drops its
  // beats, bytes and hits and is decided and fetched again after the pause,
  // so nothing of the abandoned pass reaches its verdict.
  assign fetch_flush  = (ctl == CT_ABANDON);
  assign abandon_done = (ctl == CT_ABANDON) && fetch_idle && resolver_idle;
  assign halted       = (ctl != CT_RUN) && (ctl != CT_DRAIN) && (ctl != CT_ABANDON);

  // JOB REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_mode        <= JM_EMPTY;
      job_restarted   <= 1'b0;
      job_gen_restart <= 1'b0;
      job_start_state <= '0;
      job_gen         <= '0;
    end else if (decide) begin
      job_gen_restart <= head_stale && !head_no_image;
      job_gen         <= cfg_generation;
      job_start_state <= start_state;
      if (head.job.kind == SK_RETRANS) begin
        job_restarted <= !head_blocked && retrans_restarted;
      end else begin
        job_restarted <= (head.job.kind == SK_RESTART) ||
                         (!head_pseudo && !head_blocked &&
                          (head_ctx.point[PT_RESTART_BIT] || head.job.restart));
      end
      // A blocked direction drops every job with payload or a FIN, wherever
      // its bytes lie, so a forged resend of clean bytes is never forwarded.
      if (head_blocked) begin
        job_mode <= head_carries ? JM_BLOCK_DROP : JM_BLOCK_FORWARD;
      end else if (head_no_image) begin
        job_mode <= JM_NO_IMAGE;
      end else if (head.job.kind == SK_RETRANS) begin
        job_mode <= JM_RETRANS;
      end else if (head_scan) begin
        job_mode <= JM_SCAN;
      end else begin
        job_mode <= JM_EMPTY;
      end
    end
  end

  // DIRECTION CONTEXT
  // The restarted bit is consumed by the next job that is not blocked, and a
  // flagged restart re-seeds the state. A retransmission consumes neither.
  always_comb begin
    ctx_scanned = ctx;
    ctx_scanned.point = make_point(dfa_state, point_gen(ctx.point), 1'b0);
    if (head.job.rec_write) begin
      ctx_scanned.rec[head.job.rec_slot].crc         = crc;
      ctx_scanned.rec[head.job.rec_slot].start_state = job_start_state;
      ctx_scanned.rec[head.job.rec_slot].cur_gen     = 1'b1;
    end
    if (res_block) begin
      ctx_scanned.blocked = 1'b1;
      ctx_scanned.point   = res_block_point;
      for (int slot = 0; slot < RECS; slot++) begin
        ctx_scanned.rec[slot].cur_gen = 1'b0;
      end
    end
  end

  // A NO_IMAGE job blocks its direction at the first payload byte, as a reset
  // rule matched there would.
  always_comb begin
    ctx_no_image         = ctx;
    ctx_no_image.blocked = 1'b1;
    ctx_no_image.point   = head.job.seq;
    for (int slot = 0; slot < RECS; slot++) begin
      ctx_no_image.rec[slot].cur_gen = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx <= '0;
    end else if (cmd_take && cmd.start) begin
      ctx <= cmd.ctx;
    end else if (decide && !head_pseudo && !head_blocked) begin
      ctx <= head_ctx;
      if (head.job.kind != SK_RETRANS) begin
        ctx.point[PT_RESTART_BIT] <= 1'b0;
        if (head.job.restart) begin
          ctx.point <= make_point(cfg_start_state, cfg_generation, 1'b0);
          for (int slot = 0; slot < RECS; slot++) begin
            ctx.rec[slot].cur_gen <= 1'b0;
          end
        end
      end
    end else if (ctx_commit && !head_pseudo && ((job_mode == JM_NO_IMAGE) ||
                 ((job_mode == JM_SCAN) && (head.job.kind == SK_INORDER)))) begin
      ctx <= (job_mode == JM_NO_IMAGE) ? ctx_no_image : ctx_scanned;
    end else if (abandon_done && (job_mode == JM_SCAN) && !head_pseudo) begin
      // The decision consumed the restarted bit, and the job will be decided again.
      ctx.point[PT_RESTART_BIT] <= job_restarted;
    end
  end

  // BYTE STREAM
  // The first byte of a job follows the load token, which reads the row of
  // the job's start state.
  ndp_scan_bytes #(
      .LANE_W(LANE_W)
  ) u_bytes (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (run_start),
      .flush     (ctl == CT_ABANDON),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_skip ((ctl == CT_SKIP) || (ctl == CT_ABANDON)),
      .beat_data (beat_data),
      .beat_lo   (beat_lo),
      .beat_hi   (beat_hi),
      .beat_last (beat_last),
      .cmap_load (cmap_load),
      .cmap_next (cmap_next),
      .byte_valid(byte_valid),
      .byte_take (sel_ready),
      .byte_value(byte_value),
      .byte_class(byte_class),
      .byte_off  (byte_off),
      .byte_last (byte_last)
  );

  // CLASS SELECT
  assign sel_ready = !sel_valid || step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
      sel_load  <= 1'b0;
      sel       <= '0;
    end else if (ctl == CT_ABANDON) begin
      sel_valid <= 1'b0;
    end else if (run_start) begin
      sel_valid <= 1'b1;
      sel_load  <= 1'b1;
      sel       <= SEL_W'(1'b1) << LOAD_SEL;
    end else if (sel_ready) begin
      sel_valid <= byte_valid;
      sel_load  <= 1'b0;
      sel       <= SEL_W'(1'b1) << byte_class;
    end
  end

  always_ff @(posedge clk) begin
    if (run_start) begin
      load_state <= start_state;
    end
    if (sel_ready && byte_valid) begin
      sel_byte <= byte_value;
      sel_off  <= byte_off;
      sel_last <= byte_last;
    end
  end

  // DFA LOOP
  // Only the row read, the registered one-hot select and the address input
  // sit between two reads. Every other use of the entry is registered first.
  assign step = sel_valid && (ctl == CT_RUN) && !hold && !pause;

  always_comb begin
    next_entry = '0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      next_entry |= row_rdata[class_index*ENTRY_BITS+:ENTRY_BITS] & {ENTRY_BITS{sel[class_index]}};
    end
    next_entry |= ENTRY_BITS'(load_state) & {ENTRY_BITS{sel[LOAD_SEL]}};
  end

  assign row_re   = step;
  assign row_addr = next_entry[STATE_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_valid <= 1'b0;
    end else begin
      hit_valid <= step && !sel_load && next_entry[ENTRY_BITS-1];
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      dfa_state  <= next_entry[STATE_W-1:0];
      hit_state  <= next_entry[STATE_W-1:0];
      hit_offset <= sel_off;
    end
  end

  // PAYLOAD CRC
  ndp_scan_crc u_crc (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (run_start),
      .restart(crc_restart),
      .enable (step && !sel_load),
      .data   (sel_byte),
      .crc    (crc)
  );

  // RETRANSMISSION CHECK
  assign retrans_active = !head_pseudo && !head_blocked && !cfg_scan_halted &&
                          (head.job.kind == SK_RETRANS);

  ndp_scan_verify u_verify (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_generation (cfg_generation),
      .cfg_start_state(cfg_start_state),
      .decide         (decide),
      .active         (retrans_active),
      .job            (head.job),
      .head_ctx       (head_ctx),
      .start_state    (retrans_state),
      .restarted      (retrans_restarted),
      .ctx            (ctx),
      .byte_step      (step && !sel_load),
      .crc            (crc),
      .dfa_state      (dfa_state),
      .crc_restart    (crc_restart),
      .pass           (retrans_pass)
  );

  // MATCH RESOLVER
  ndp_scan_resolver #(
      .QUEUE_DEPTH  (MATCH_DEPTH),
      .ACCEPT_ADDR_W(ACCEPT_ADDR_W),
      .MLIST_ADDR_W (MLIST_ADDR_W)
  ) u_resolver (
      .clk         (clk),
      .rst_n       (rst_n),
      .hit_valid   (hit_valid),
      .hit_state   (hit_state),
      .hit_offset  (hit_offset),
      .hold        (hold),
      .idle        (resolver_idle),
      .clear       (run_start),
      .seq         (head.job.seq),
      .n_match     (res_n_match),
      .overflow    (res_overflow),
      .match       (res_match),
      .strongest   (res_strongest),
      .block_found (res_block),
      .block_point (res_block_point),
      .accept_re   (accept_re),
      .accept_addr (accept_addr),
      .accept_rdata(accept_rdata),
      .mlist_re    (mlist_re),
      .mlist_addr  (mlist_addr),
      .mlist_rdata (mlist_rdata)
  );

  // VERDICT
  always_comb begin
    verdict           = '0;
    verdict.job       = head.job;
    verdict.verdict   = VD_FORWARD;
    verdict.reason    = RSN_NONE;
    verdict.action    = RA_ALERT;
    verdict.gen       = job_gen;
    verdict.restarted = job_restarted;
    case (job_mode)
      JM_SCAN, JM_RETRANS: begin
        verdict.matched  = (res_n_match != '0);
        verdict.action   = res_strongest;
        verdict.n_match  = res_n_match;
        verdict.overflow = res_overflow;
        verdict.match    = res_match;
        if (res_block) begin
          verdict.block_point = res_block_point;
        end
        if ((res_n_match != '0) && (res_strongest != RA_ALERT)) begin
          verdict.verdict = VD_DROP;
          verdict.reason  = RSN_RULE;
        end
      end
      JM_BLOCK_DROP: begin
        verdict.verdict     = VD_DROP;
        verdict.reason      = RSN_BLOCKED;
        verdict.block_point = ctx.point;
        verdict.restarted   = 1'b0;
      end
      JM_BLOCK_FORWARD: begin
        verdict.block_point = ctx.point;
        verdict.restarted   = 1'b0;
      end
      JM_NO_IMAGE: begin
        verdict.verdict     = VD_DROP;
        verdict.reason      = RSN_NO_IMAGE;
        verdict.action      = RA_RESET;
        verdict.block_point = head.job.seq;
        verdict.restarted   = 1'b0;
        verdict.halted      = 1'b1;
      end
      JM_EMPTY: begin
      end
      default: begin
      end
    endcase

    // A retransmission that differs from what was scanned is an overlap.
    if ((job_mode == JM_RETRANS) && !retrans_pass) begin
      verdict.verdict     = VD_CLASS;
      verdict.reason      = RSN_OVERLAP;
      verdict.matched     = 1'b0;
      verdict.action      = RA_ALERT;
      verdict.n_match     = '0;
      verdict.overflow    = 1'b0;
      verdict.match       = '0;
      verdict.block_point = '0;
    end
  end

  // VERDICT SLOT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (slot_write) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_write) begin
      out_verdict     <= verdict;
      out_gen_restart <= job_gen_restart;
    end
  end

endmodule
