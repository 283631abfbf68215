// Handshake and pipeline checks of one scan engine.
module ndp_scan_engine_chk
  import ndp_pkg::*;
#(
    parameter int CREDIT_W    = 3,
    parameter int JOB_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,

    // COMMANDS AND HAND-BACK
    input logic      cmd_valid,
    input logic      cmd_ready,
    input logic      cmd_start,
    input logic      cmd_last,
    input logic      open,
    input logic      done_valid,
    input logic      done_ready,
    input scan_dir_t done_ctx,
    input logic      release_dir,

    // PACKET BUFFER READS
    input logic rd_req_valid,
    input logic rd_req_ready,
    input logic rd_rsp_valid,
    input logic meta_valid,
    input logic [CREDIT_W-1:0] inflight,
    input logic [CREDIT_W-1:0] meta_count,
    input logic [CREDIT_W-1:0] buf_count,
    input logic meta_push,
    input logic meta_in_ready,
    input logic buf_push,
    input logic buf_in_ready,

    // QUEUES
    input logic jobq_push,
    input logic jobq_in_ready,
    input logic hit_valid,
    input logic queue_in_ready,

    // DFA LOOP
    input logic row_re,
    input logic running,
    input logic step,
    input logic sel_load,

    // PAUSE
    input logic pause,
    input logic halted,
    input logic scan_halted,
    input logic accept_re,
    input logic mlist_re,
    input logic abandon,
    input logic abandon_done,
    input logic jobq_pop,
    input logic [JOB_COUNT_W-1:0] jobq_count,
    input logic [JOB_COUNT_W-1:0] jobq_pending,

    // VERDICT SLOT
    input logic     out_valid,
    input logic     out_ready,
    input verdict_t out_verdict,

    // DIRECTION CONTEXT
    input scan_dir_t ctx,
    input logic      decide,
    input logic      retrans_mode,
    input logic      retrans_pass
);

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // The disable reads rst_n as it is now, not as sampled. Properties that
  // look back an edge or start a |=> attempt are also gated on sampled rst_n,
  // so that a reset of one edge is not judged against the edge after it.

  // SERVICE PERIODS
  a_start_closed :
  assert property (cmd_valid && cmd_ready && cmd_start |-> !open);
  a_job_open :
  assert property (cmd_valid && cmd_ready && !cmd_start |-> open);
  a_done_hold :
  assert property (rst_n && done_valid && !done_ready |=> done_valid && $stable(done_ctx));
  a_release_pulse :
  assert property (rst_n && release_dir |=> !release_dir);
  a_release_after_verdict :
  assert property ($past(rst_n) && release_dir |-> $past(out_valid && out_ready));
  c_period :
  cover property (cmd_valid && cmd_ready && cmd_start && cmd_last);

  // PACKET BUFFER READS
  a_req_hold :
  assert property (rst_n && rd_req_valid && !rd_req_ready |=> rd_req_valid);
  a_rsp_expected :
  assert property (rd_rsp_valid |-> meta_valid);
  a_beat_room :
  assert property (buf_push |-> buf_in_ready);
  // Every credit is held by exactly one read in flight or one buffered beat.
  a_credits :
  assert property (inflight == meta_count + buf_count);
  a_meta_room :
  assert property (meta_push |-> meta_in_ready);

  // QUEUES
  a_job_room :
  assert property (jobq_push |-> jobq_in_ready);
  a_hit_room :
  assert property (hit_valid |-> queue_in_ready);

  // DFA LOOP
  a_read_running :
  assert property (row_re |-> running);
  a_step_read :
  assert property (step |-> row_re);
  c_load :
  cover property (step && sel_load);

  // PAUSE
  // A halted engine reads no table while the loader may write them, and an
  // abandoned job stays at the head of its queue.
  a_halted_no_read :
  assert property (pause && halted |-> !row_re && !accept_re && !mlist_re);
  a_halted_stays :
  assert property (rst_n && pause && halted |=> halted || !pause);
  // Without an image no table is read at all.
  a_scan_halted_no_read :
  assert property (scan_halted |-> !row_re && !accept_re && !mlist_re);
  a_abandon_no_step :
  assert property (abandon |-> !step);
  a_abandon_keeps_head :
  assert property (abandon |-> !jobq_pop);

  // The prefetch cursor stays between the head and the tail of the job queue.
  a_jobs_cursor :
  assert property (jobq_pending <= jobq_count);
  a_jobs_fetched :
  assert property (jobq_pop |-> jobq_pending < jobq_count);
  c_abandon :
  cover property (abandon_done);

  // RETRANSMISSIONS
  // A rescan leaves the scan part as it was once the job was taken up.
  a_retrans_stores_nothing :
  assert property (rst_n && retrans_mode && !decide && !(cmd_valid && cmd_ready && cmd_start) |=>
                   $stable(ctx));

  a_retrans_overlap :
  assert property (out_valid && (out_verdict.job.kind == SK_RETRANS) &&
                   (out_verdict.verdict == VD_CLASS) |->
                   (out_verdict.reason == RSN_OVERLAP) && (out_verdict.n_match == '0));

  c_retrans_pass :
  cover property (retrans_mode && retrans_pass);

  // BLOCKED AND NO_IMAGE
  a_blocked_carries :
  assert property (out_valid && (out_verdict.reason == RSN_BLOCKED) |->
                   (out_verdict.job.pay_len != '0) || out_verdict.job.flags[TCP_FIN]);
  a_halted_reason :
  assert property (out_valid && out_verdict.halted |->
                   (out_verdict.reason == RSN_NO_IMAGE) && (out_verdict.verdict == VD_DROP) &&
                   (out_verdict.action == RA_RESET) && !out_verdict.restarted &&
                   (out_verdict.n_match == '0) && (out_verdict.job.pay_len != '0));
  a_no_image_halted :
  assert property (out_valid && (out_verdict.reason == RSN_NO_IMAGE) |-> out_verdict.halted);
  c_no_image :
  cover property (out_valid && out_verdict.halted);

  // VERDICT SLOT
  a_out_hold :
  assert property (rst_n && out_valid && !out_ready |=> out_valid && $stable(out_verdict));

endmodule

bind ndp_scan_engine ndp_scan_engine_chk #(
    .CREDIT_W   ($clog2(BEATS + 1)),
    .JOB_COUNT_W(JOB_COUNT_W)
) u_engine_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_valid     (cmd_valid),
    .cmd_ready     (cmd_ready),
    .cmd_start     (cmd.start),
    .cmd_last      (cmd.last),
    .open          (open),
    .done_valid    (done_valid),
    .done_ready    (done_ready),
    .done_ctx      (done_ctx),
    .release_dir   (release_dir),
    .rd_req_valid  (rd_req_valid),
    .rd_req_ready  (rd_req_ready),
    .rd_rsp_valid  (rd_rsp_valid),
    .meta_valid    (u_fetch.meta_valid),
    .inflight      (u_fetch.inflight),
    .meta_count    (u_fetch.meta_count),
    .buf_count     (u_fetch.buf_count),
    .meta_push     (u_fetch.issue),
    .meta_in_ready (u_fetch.meta_in_ready),
    .buf_push      (u_fetch.buf_push),
    .buf_in_ready  (u_fetch.buf_in_ready),
    .jobq_push     (cmd_take),
    .jobq_in_ready (jobq_in_ready),
    .hit_valid     (hit_valid),
    .queue_in_ready(u_resolver.queue_in_ready),
    .row_re        (row_re),
    .running       (ctl == CT_RUN),
    .step          (step),
    .sel_load      (sel_load),
    .pause         (pause),
    .halted        (halted),
    .scan_halted   (cfg_scan_halted),
    .accept_re     (accept_re),
    .mlist_re      (mlist_re),
    .abandon       (ctl == CT_ABANDON),
    .abandon_done  (abandon_done),
    .jobq_pop      (jobq_pop),
    .jobq_count    (jobq_count),
    .jobq_pending  (u_jobs.pending),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_verdict   (out_verdict),
    .ctx           (ctx),
    .decide        (decide),
    .retrans_mode  (job_mode == JM_RETRANS),
    .retrans_pass  (retrans_pass)
);
