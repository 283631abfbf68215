// TCP read-modify-write stage with write forwarding per cache entry.
module ndp_tcp
  import ndp_pkg::*;
  import ndp_tcp_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  cfg_t               cfg,
           ndp_hs_if.dst       lookup,
           ndp_hs_if.src       tcp_wr,
           ndp_hs_if.src       job,
           ndp_hs_if.src       frame_cmd,
    output logic               open_valid,  // one cycle, no ready
    output logic [ENTRY_W-1:0] open_entry
);

  // The block configuration holds nothing this stage uses, and the lookup
  // carries the flow key and timestamp options, which the rules ignore.
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t    unused_cfg;
  lookup_t unused_lookup;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_cfg    = cfg;
  assign unused_lookup = lookup.data;

  function automatic logic is_tracked(input lk_status_e status);
    return (status == LK_HIT) || (status == LK_NEW) || (status == LK_PICKUP) ||
           (status == LK_RESET_CMD) || (status == LK_REENTRY);
  endfunction

  // PIPELINE CONTROL
  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  logic s1_go;
  logic s1_load;
  logic s2_go;
  logic s3_go;
  logic s2_load;
  logic s3_load;
  logic out_free;
  logic hazard;
  logic job_valid_q;
  logic cmd_valid_q;
  logic wr_valid_q;

  assign out_free     = (!job_valid_q || job.ready) && (!cmd_valid_q || frame_cmd.ready) &&
                        (!wr_valid_q || tcp_wr.ready);
  assign s3_go = s3_valid && out_free;
  assign s3_load = !s3_valid || out_free;
  assign s2_go = s2_valid && s3_load;
  assign s2_load = !s2_valid || s3_load;
  assign s1_go = s1_valid && !hazard && s2_load;
  assign s1_load = !s1_valid || s1_go;

  // The lookup is taken only where S1 moves on whatever the output readies, so
  // no path of gates joins those inputs to lookup.ready. Behind a full S2 and
  // S3 this takes one lookup every other cycle.
  assign lookup.ready = !s1_valid || (!hazard && (!s2_valid || !s3_valid));

  // S1 INPUT REGISTER
  lookup_t lk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (s1_load) begin
      s1_valid <= lookup.valid && lookup.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup.valid && lookup.ready) begin
      lk <= lookup.data;
    end
  end

  // FORWARDING WINDOW
  // The TCP part in a lookup was read before the writes of the last few
  // operations reached ndp_flow, so the newest write kept here for the same
  // entry wins. A new or picked-up entry, and a hit holding the entry's only
  // pin, carry a current TCP part and clear older copies of that entry.
  logic        [CELL_DEPTH-1:0]                    hist_valid;
  logic        [CELL_DEPTH-1:0][      ENTRY_W-1:0] hist_entry;
  logic        [CELL_DEPTH-1:0][FRAME_CELLS_W-1:0] hist_add;
  tcp_ctx_t    [ FWD_DEPTH-1:0]                    hist_ctx;
  flow_state_e [ FWD_DEPTH-1:0]                    hist_state;

  logic        [CELL_DEPTH-1:0]                    hist_match;
  logic        [ FWD_DEPTH-1:0]                    hist_pick;
  logic                                            s1_tracked;
  logic                                            s1_current;
  logic                                            s1_forward;

  assign s1_tracked = is_tracked(lk.status);
  assign s1_current = (lk.status == LK_NEW) || (lk.status == LK_PICKUP) ||
                      ((lk.status == LK_HIT) && lk.sole_pin);

  always_comb begin
    for (int i = 0; i < CELL_DEPTH; i++) begin
      hist_match[i] = hist_valid[i] && (hist_entry[i] == lk.entry);
    end
  end

  always_comb begin
    hist_pick = '0;
    for (int i = FWD_DEPTH - 1; i >= 0; i--) begin
      if (hist_match[i]) begin
        hist_pick    = '0;
        hist_pick[i] = 1'b1;
      end
    end
  end

  assign s1_forward = s1_tracked && !s1_current && (|hist_match[FWD_DEPTH-1:0]);

  tcp_ctx_t    fwd_ctx;
  flow_state_e fwd_state;

  always_comb begin
    fwd_ctx   = lk.ctx;
    fwd_state = lk.state;
    if (s1_forward) begin
      fwd_ctx   = '0;
      fwd_state = FS_FREE;
      for (int i = 0; i < FWD_DEPTH; i++) begin
        if (hist_pick[i]) begin
          fwd_ctx   = fwd_ctx | hist_ctx[i];
          fwd_state = flow_state_e'(fwd_state | hist_state[i]);
        end
      end
    end
  end

  // CELL COUNT
  // Cell counts also fall when ndp_act releases pins, which this stage never
  // sees, so the lookup's own count is used plus the adds that its read
  // missed. ndp_flow counts the same writes as they land, so the writes it
  // had not applied at the read are the newest entries of the history
  // (unseen of them). The history is deeper than for the TCP part because
  // the count is read earlier, in the set pipeline.
  logic [WR_COUNT_W-1:0] wr_pushed;
  logic [WR_COUNT_W-1:0] unseen;
  logic [ CAP_W-1:0]     fwd_cells;

  assign unseen = wr_pushed - lk.wr_count;

  always_comb begin
    fwd_cells = CAP_W'(lk.cells);
    if (s1_tracked) begin
      for (int i = 0; i < CELL_DEPTH; i++) begin
        if (hist_match[i] && (WR_COUNT_W'(i) < unseen)) begin
          fwd_cells = fwd_cells + CAP_W'(hist_add[i]);
        end
      end
    end
  end

  // S1 HAZARD
  // An operation on an entry still in S2 or S3 waits until that write has
  // entered the forwarding window.
  op_t s2_op;
  op_t s3_op;

  assign hazard = s1_tracked && ((s2_valid && is_tracked(
      s2_op.status
  ) && (s2_op.entry == lk.entry)) || (s3_valid && is_tracked(
      s3_op.status
  ) && (s3_op.entry == lk.entry)));

  // S1 SYNCHRONIZE AND REOPEN
  logic     s1_dir;
  logic     s1_syn;
  logic     s1_rst;
  logic     s1_ack;
  logic     s1_fin;
  logic     s1_sync;
  logic     s1_reopen;
  tcp_ctx_t s1_ctx;
  op_t      s1_op;

  assign s1_dir = lk.desc.dir;
  assign s1_syn = lk.desc.flags[TCP_SYN];
  assign s1_rst = lk.desc.flags[TCP_RST];
  assign s1_ack = lk.desc.flags[TCP_ACK];
  assign s1_fin = lk.desc.flags[TCP_FIN];

  // A picked-up direction takes N from its first segment. A direction of an
  // established flow that has not been seen yet does the same on a segment
  // that is neither SYN nor RST.
  assign s1_sync   = (lk.status == LK_PICKUP) ||
                     (((lk.status == LK_HIT) || (lk.status == LK_NEW)) &&
                      (fwd_state == FS_ESTABLISHED) && !fwd_ctx.dir[s1_dir].syn_seen &&
                      !s1_syn && !s1_rst);
  assign s1_reopen = ((lk.status == LK_HIT) || (lk.status == LK_NEW) ||
                      (lk.status == LK_PICKUP)) &&
                     (fwd_state == FS_CLOSED) && s1_syn && !s1_ack && lk.sole_pin;

  // A SYN-ACK's window is never scaled. A reopen clears the scale, but only
  // a SYN reopens, so the stored context gives the same shift.
  logic [3:0] s1_shift;

  assign s1_shift = (s1_syn || !fwd_ctx.dir[s1_dir].wscale_ok) ? 4'd0 : fwd_ctx.dir[s1_dir].wscale;

  always_comb begin
    s1_ctx = fwd_ctx;
    if (s1_reopen) begin
      s1_ctx                   = '0;
      s1_ctx.dir[0].scan_reset = 1'b1;
      s1_ctx.dir[1].scan_reset = 1'b1;
    end else if (s1_sync) begin
      s1_ctx.dir[s1_dir].syn_seen = 1'b1;
      s1_ctx.dir[s1_dir].nxt      = lk.desc.seq;
      s1_ctx.dir[s1_dir].port     = lk.desc.port;
    end
  end

  always_comb begin
    s1_op = '0;
    s1_op.seg.handle = lk.desc.handle;
    s1_op.seg.frame_len = lk.desc.frame_len;
    s1_op.seg.cells = lk.desc.cells;
    s1_op.seg.port = lk.desc.port;
    s1_op.seg.is_v6 = lk.desc.is_v6;
    s1_op.seg.dir = lk.desc.dir;
    s1_op.seg.l3_off = lk.desc.l3_off;
    s1_op.seg.src_off = lk.desc.src_off;
    s1_op.seg.dst_off = lk.desc.dst_off;
    s1_op.seg.l4_off = lk.desc.l4_off;
    s1_op.seg.pay_off = lk.desc.pay_off;
    s1_op.seg.pay_len = lk.desc.pay_len;
    s1_op.seg.seq = lk.desc.seq;
    s1_op.seg.ack = lk.desc.ack;
    s1_op.seg.flags = lk.desc.flags;
    s1_op.seg.window = lk.desc.window;
    s1_op.seg.wscale_valid = lk.desc.opt_wscale_valid;
    s1_op.seg.wscale = lk.desc.opt_wscale;
    s1_op.status = lk.status;
    s1_op.reason = lk.reason;
    s1_op.entry = lk.entry;
    s1_op.flow_id = lk.flow_id;
    s1_op.sole_pin = lk.sole_pin;
    s1_op.cells = fwd_cells;
    s1_op.state = s1_reopen ? FS_SYN_ONLY : fwd_state;
    s1_op.state_before = fwd_state;
    s1_op.synced = s1_sync;
    s1_op.reopened = s1_reopen;
    s1_op.len_fin = {1'b0, lk.desc.pay_len} + (LEN_W + 1)'(s1_fin);
    s1_op.len_syn = {1'b0, lk.desc.pay_len} + (LEN_W + 1)'(s1_fin) + (LEN_W + 1)'(1);
    s1_op.len_syn_wre      = {2'b00, lk.desc.pay_len} + (LEN_W + 2)'(s1_fin) +
                             (LEN_W + 2)'(SYN_WINDOW + 1);
    s1_op.data_seq = lk.desc.seq + 32'(s1_syn);
    s1_op.seg_end = lk.desc.seq + 32'(lk.desc.pay_len);
  end

  // S2 REGISTER
  // The fields of the segment's own direction and the scaled window are
  // selected in S1, so that the direction bit does not fan out ahead of the
  // S2 compares.
  tcp_ctx_t s2_ctx;
  logic [31:0] s2_own_nxt;
  logic [31:0] s2_own_wre;
  logic [31:0] s2_peer_nxt;
  logic [31:0] s2_window;  // scaled
  logic [31:0] s2_seq_next;  // seq + 1

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (s2_load) begin
      s2_valid <= s1_go;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_go) begin
      s2_op       <= s1_op;
      s2_ctx      <= s1_ctx;
      s2_own_nxt  <= s1_ctx.dir[s1_dir].nxt;
      s2_own_wre  <= s1_ctx.dir[s1_dir].wre;
      s2_peer_nxt <= s1_ctx.dir[~s1_dir].nxt;
      s2_window   <= 32'(lk.desc.window) << s1_shift;
      s2_seq_next <= lk.desc.seq + 32'd1;
    end
  end

  // S2 SEQUENCE ARITHMETIC
  logic                         s2_dir;
  logic   [    31:0]            s2_seq;
  logic   [    31:0]            s2_ack;
  logic   [    31:0]            s2_end;
  logic   [    31:0]            own_nxt;
  logic   [    31:0]            own_wre;
  logic   [RECS-1:0][LEN_W-1:0] own_rec_len;
  logic   [RECS-1:0][     31:0] own_rec_start;
  logic   [RECS-1:0][     31:0] own_rec_end;
  logic   [RECS-1:0]            own_rec_held;
  logic   [    31:0]            peer_nxt;
  logic   [RECS-1:0][     31:0] peer_rec_start;
  logic   [RECS-1:0][LEN_W-1:0] peer_rec_len;
  logic   [ CAP_W:0]            s2_cells_sum;
  check_t                       s2_chk;

  assign s2_dir         = s2_op.seg.dir;
  assign s2_seq         = s2_op.seg.seq;
  assign s2_ack         = s2_op.seg.ack;
  // The end is added in S1, so that the window compares start from a register.
  assign s2_end         = s2_op.seg_end;
  assign own_nxt        = s2_own_nxt;
  assign own_wre        = s2_own_wre;
  assign own_rec_len    = s2_ctx.dir[s2_dir].rec_len;
  assign own_rec_start  = s2_ctx.dir[s2_dir].rec_start;
  assign peer_nxt       = s2_peer_nxt;
  assign peer_rec_start = s2_ctx.dir[~s2_dir].rec_start;
  assign peer_rec_len   = s2_ctx.dir[~s2_dir].rec_len;

  assign s2_cells_sum   = (CAP_W + 1)'(s2_op.cells) + (CAP_W + 1)'(s2_op.seg.cells);

  always_comb begin
    for (int r = 0; r < RECS; r++) begin
      own_rec_held[r] = (own_rec_len[r] != '0);
      own_rec_end[r]  = own_rec_start[r] + 32'(own_rec_len[r]);
    end
  end

  always_comb begin
    s2_chk             = '0;
    s2_chk.seq_eq_nxt  = (s2_seq == own_nxt);
    s2_chk.nxt_lt_seq  = seq_lt(own_nxt, s2_seq);
    s2_chk.seq_lt_nxt  = seq_lt(s2_seq, own_nxt);
    s2_chk.end_le_wre  = seq_le(s2_end, own_wre);
    s2_chk.seq_le_wre  = seq_le(s2_seq, own_wre);
    s2_chk.ack_le_peer = seq_le(s2_ack, peer_nxt);
    s2_chk.ack_eq_peer = (s2_ack == peer_nxt);
    s2_chk.syn_repeat  = (own_nxt == s2_seq_next);
    s2_chk.cap_ok      = (s2_cells_sum <= (CAP_W + 1)'(FLOW_CAP_CELLS));
    for (int r = 0; r < RECS; r++) begin
      s2_chk.retire[r] = (peer_rec_len[r] != '0) &&
          seq_le(peer_rec_start[r] + 32'(peer_rec_len[r]), s2_ack);
    end
    for (int r = RECS - 1; r >= 0; r--) begin
      if (own_rec_len[r] == '0) begin
        s2_chk.slot_free = 1'b1;
        s2_chk.slot      = REC_W'(r);
      end
    end
    s2_chk.nxt_data = s2_seq + 32'(s2_op.len_fin);
    s2_chk.nxt_syn  = s2_seq + 32'(s2_op.len_syn);
    s2_chk.wre_syn  = s2_seq + 32'(s2_op.len_syn_wre);
    s2_chk.wre_peer = s2_ack + s2_window;

    // Records a retransmission may cover
    for (int r = 0; r < RECS; r++) begin
      s2_chk.rec_at_seq[r] = own_rec_held[r] && (own_rec_start[r] == s2_seq);
      s2_chk.rec_at_end[r] = own_rec_held[r] && (own_rec_end[r] == s2_end);
      s2_chk.rec_after[r]  = own_rec_held[r] && (own_rec_start[r] == s2_end);
      for (int b = 0; b < RECS; b++) begin
        s2_chk.rec_link[r][b] = own_rec_held[r] && own_rec_held[b] &&
            (own_rec_start[b] == own_rec_end[r]);
      end
    end
    s2_chk.end_le_nxt = seq_le(s2_end, own_nxt);
    s2_chk.end_eq_nxt = (s2_end == own_nxt);
  end

  // S3 REGISTER
  tcp_ctx_t s3_ctx;
  check_t   s3_chk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else if (s3_load) begin
      s3_valid <= s2_go;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_go) begin
      s3_op  <= s2_op;
      s3_ctx <= s2_ctx;
      s3_chk <= s2_chk;
    end
  end

  // S3 RULES
  logic       rule_job_valid;
  job_t       rule_job;
  logic       rule_cmd_valid;
  frame_cmd_t rule_cmd;
  logic       rule_wr_valid;
  tcp_wr_t    rule_wr;

  ndp_tcp_rules u_rules (
      .op       (s3_op),
      .ctx      (s3_ctx),
      .chk      (s3_chk),
      .job_valid(rule_job_valid),
      .job      (rule_job),
      .cmd_valid(rule_cmd_valid),
      .cmd      (rule_cmd),
      .wr_valid (rule_wr_valid),
      .wr       (rule_wr)
  );

  // S4 OUTPUT REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      cmd_valid_q <= 1'b0;
      wr_valid_q  <= 1'b0;
    end else begin
      if (s3_go) begin
        job_valid_q <= rule_job_valid;
        cmd_valid_q <= rule_cmd_valid;
        wr_valid_q  <= rule_wr_valid;
      end else begin
        if (job.ready) begin
          job_valid_q <= 1'b0;
        end
        if (frame_cmd.ready) begin
          cmd_valid_q <= 1'b0;
        end
        if (tcp_wr.ready) begin
          wr_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_go) begin
      job.data       <= rule_job;
      frame_cmd.data <= rule_cmd;
      tcp_wr.data    <= rule_wr;
    end
  end

  assign job.valid       = job_valid_q;
  assign frame_cmd.valid = cmd_valid_q;
  assign tcp_wr.valid    = wr_valid_q;

  // OPEN NOTICE
  // Raised with the outputs of every segment that rule 1 reopened, job or
  // frame command alike, so ndp_act marks the entry before any verdict of
  // the new connection reaches it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
    end else begin
      open_valid <= s3_go && s3_op.reopened;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_go) begin
      open_entry <= s3_op.entry;
    end
  end

  // FORWARDING WINDOW UPDATE
  logic                  hist_push;
  logic [CELL_DEPTH-1:0] hist_kill;

  assign hist_push = s3_go && rule_wr_valid;
  assign hist_kill = (s1_go && s1_current) ? hist_match : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_valid <= '0;
      wr_pushed  <= '0;
    end else if (hist_push) begin
      hist_valid <= {hist_valid[CELL_DEPTH-2:0] & ~hist_kill[CELL_DEPTH-2:0], 1'b1};
      wr_pushed  <= wr_pushed + WR_COUNT_W'(1);
    end else begin
      hist_valid <= hist_valid & ~hist_kill;
    end
  end

  always_ff @(posedge clk) begin
    if (hist_push) begin
      hist_entry <= {hist_entry[CELL_DEPTH-2:0], rule_wr.entry};
      hist_add   <= {hist_add[CELL_DEPTH-2:0], rule_wr.cells_add};
      hist_ctx   <= {hist_ctx[FWD_DEPTH-2:0], rule_wr.ctx};
      hist_state <= {hist_state[FWD_DEPTH-2:0], rule_wr.state};
    end
  end

endmodule
