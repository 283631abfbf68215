// Rules of ndp_tcp: one output per lookup, forwarding hazards and output fields.
module ndp_tcp_chk
  import ndp_pkg::*;
  import ndp_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PIPELINE
    input logic                     s1_go,
    input logic                     s1_tracked,
    input logic    [WR_COUNT_W-1:0] unseen,
    // The newest write is the one the cover leaves out.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [CELL_DEPTH-1:0] cells_match,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     s2_valid,
    input logic                     s3_valid,
    input logic                     s3_go,
    input lk_status_e               s2_status,
    input logic       [ENTRY_W-1:0] s2_entry,
    input lk_status_e               s3_status,
    input logic       [ENTRY_W-1:0] s3_entry,
    input logic                     rule_job_valid,
    input logic                     rule_cmd_valid,
    input logic                     rule_wr_valid,
    // The retransmission checks read a few fields of the rule outputs.
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t                     rule_job,
    input tcp_wr_t                  rule_wr,
    /* verilator lint_on UNUSEDSIGNAL */

    // OUTPUTS
    input logic       job_valid,
    input logic       job_ready,
    input job_t       job_data,
    input logic       cmd_valid,
    input logic       cmd_ready,
    input frame_cmd_t cmd_data,
    input logic       wr_valid,
    input logic       wr_ready,
    input tcp_wr_t    wr_data,

    // OPEN NOTICE
    input logic               s3_reopened,
    input logic               open_valid,
    input logic [ENTRY_W-1:0] open_entry
);

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  function automatic logic tracked(input lk_status_e status);
    return (status == LK_HIT) || (status == LK_NEW) || (status == LK_PICKUP) ||
           (status == LK_RESET_CMD) || (status == LK_REENTRY);
  endfunction

  // The sum reads only the record lengths and count of the job.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] retrans_covered(input job_t job);
    logic [31:0] total;
    total = '0;
    for (int k = 0; k < RECS; k++) begin
      if ((REC_W + 1)'(k) < job.rec_count) begin
        total = total + 32'(job.rec_lens[k]);
      end
    end
    return total;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ONE OUTPUT PER LOOKUP
  a_one_output :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s3_go |-> (32'(rule_job_valid) + 32'(rule_cmd_valid) == 32'd1));

  a_reset_marker :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s3_go && (s3_status == LK_RESET_CMD) |-> rule_job_valid && rule_job.hold && rule_job.closes);

  a_write_tracked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s3_go && rule_wr_valid |-> tracked(
      s3_status
  ) && (s3_status != LK_REJECT));

  a_reset_writes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s3_go && (s3_status == LK_RESET_CMD) |-> rule_wr_valid);

  // READ-MODIFY-WRITE WINDOW
  // Two operations on one entry are never in S2 and S3 together.
  a_no_entry_overlap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s2_valid && s3_valid && tracked(
      s2_status
  ) && tracked(
      s3_status
  ) |-> (s2_entry != s3_entry));

  // CELL COUNT FORWARDING
  // At most ten writes can be pushed between a lookup's read of the count and
  // its check, and the history must still hold every one of them.
  a_cells_unseen :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s1_go && s1_tracked |-> (unseen <= WR_COUNT_W'(CELL_DEPTH)));

  // an add the count missed that is not the newest write
  logic [CELL_DEPTH-1:1] unseen_match;

  always_comb begin
    for (int i = 1; i < CELL_DEPTH; i++) begin
      unseen_match[i] = cells_match[i] && (WR_COUNT_W'(i) < unseen);
    end
  end

  c_cells_unseen :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s1_go && s1_tracked && (|unseen_match));

  // OUTPUT HOLD
  // The sampled rst_n starts no attempt at a reset edge, because the disable
  // reads rst_n as it is at evaluation, which can already be released.
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && job_valid && !job_ready |=> job_valid && $stable(
      job_data
  ));

  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_data
  ));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_data
  ));

  // OUTPUT FIELDS
  a_pseudo_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_valid && job_data.pseudo |->
    (job_data.kind == SK_RESTART) && job_data.restart && !job_data.counted && !job_data.fresh);

  a_tracked_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_valid && !job_data.pseudo |->
    (job_data.counted == !job_data.hold) && !job_data.restart && (job_data.kind != SK_RESTART));

  // HELD SEGMENTS
  // A held segment writes nothing, so it changes no TCP state and adds no
  // cells, and a released one is never held again.
  a_hold_no_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s3_go && rule_job_valid && rule_job.hold && (s3_status != LK_RESET_CMD) |-> !rule_wr_valid);

  a_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s3_go && (s3_status == LK_REENTRY) |-> !(rule_job_valid && rule_job.hold));

  a_hold_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_valid && job_data.hold && !job_data.closes |->
    !job_data.rec_write && !job_data.fresh &&
    ((job_data.pay_len != '0) || job_data.flags[TCP_FIN] || job_data.flags[TCP_RST]) &&
    !job_data.flags[TCP_SYN]);

  a_record_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_valid && job_data.rec_write |->
    (job_data.kind == SK_INORDER) && (job_data.pay_len != '0));

  // An honoured RST with data is scanned in order and takes no record.
  a_rst_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_valid && !job_data.pseudo && !job_data.hold && job_data.flags[TCP_RST] &&
    (job_data.pay_len != '0) |-> (job_data.kind == SK_INORDER) && !job_data.rec_write &&
    job_data.closes);

  // RETRANSMISSIONS
  // Only the cell count of the entry may change.
  a_retrans_no_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s3_go && rule_job_valid && (rule_job.kind == SK_RETRANS) |->
    rule_wr_valid && !rule_wr.ctx_en && !rule_wr.state_en &&
    (rule_wr.cells_add == rule_job.cells));

  a_retrans_records :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_valid && (job_data.kind == SK_RETRANS) |->
    (job_data.pay_len != '0) && !job_data.rec_write && !job_data.fresh &&
    (job_data.rec_count != '0) && (job_data.rec_count <= (REC_W + 1)'(RECS)) &&
    (job_data.rec_first == job_data.rec_order[0]) &&
    (retrans_covered(
      job_data
  ) == 32'(job_data.pay_len)));

  a_record_fields_retrans :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_valid && (job_data.kind != SK_RETRANS) |->
    (job_data.rec_count == '0) && !job_data.rec_next && !job_data.rec_at_n);

  c_retrans :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_valid && job_ready && (job_data.kind == SK_RETRANS) && (job_data.rec_count > 1));

  a_cmd_reason :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cmd_valid |-> (cmd_data.reason != RSN_NONE) && !cmd_data.bypass && !cmd_data.counted);

  // OPEN NOTICE
  // One notice for each reopened segment, raised with its job or frame
  // command. Only a SYN without ACK reopens, and every one with RST is
  // dropped without a job. The notice is checked only from the second edge
  // after reset, because the third stage sampled at a reset edge still holds
  // the segment that the reset dropped.
  a_open_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) |-> open_valid == $past(s3_go && s3_reopened));

  a_open_output :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    open_valid |-> (job_valid && !job_data.pseudo && (job_data.entry == open_entry) &&
                    job_data.flags[TCP_SYN] && !job_data.flags[TCP_ACK]) ||
                   (cmd_valid && (cmd_data.entry == open_entry) && !job_valid));

  c_open_job :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) open_valid && job_valid);

  c_open_dropped :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) open_valid && cmd_valid);

  a_wr_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    wr_valid && wr_data.state_en |-> (wr_data.state != FS_FREE));

endmodule

bind ndp_tcp ndp_tcp_chk u_ndp_tcp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s1_go         (s1_go),
    .s1_tracked    (s1_tracked),
    .unseen        (unseen),
    .cells_match   (hist_match),
    .s2_valid      (s2_valid),
    .s3_valid      (s3_valid),
    .s3_go         (s3_go),
    .s2_status     (s2_op.status),
    .s2_entry      (s2_op.entry),
    .s3_status     (s3_op.status),
    .s3_entry      (s3_op.entry),
    .rule_job_valid(rule_job_valid),
    .rule_cmd_valid(rule_cmd_valid),
    .rule_wr_valid (rule_wr_valid),
    .rule_job      (rule_job),
    .rule_wr       (rule_wr),
    .job_valid     (job.valid),
    .job_ready     (job.ready),
    .job_data      (job.data),
    .cmd_valid     (frame_cmd.valid),
    .cmd_ready     (frame_cmd.ready),
    .cmd_data      (frame_cmd.data),
    .wr_valid      (tcp_wr.valid),
    .wr_ready      (tcp_wr.ready),
    .wr_data       (tcp_wr.data),
    .s3_reopened   (s3_op.reopened),
    .open_valid    (open_valid),
    .open_entry    (open_entry)
);
