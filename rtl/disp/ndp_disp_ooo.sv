// Out-of-order table: held segments per flow direction, sorted by sequence.
module ndp_disp_ooo
  import ndp_pkg::*;
  import ndp_disp_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] now,
    input logic [TIME_W-1:0] timeout,

    // HOLD-FREE REQUESTS FROM THE AGING SWEEP
    input logic               sweep_free_valid,  // one-cycle pulse, no ready
    input logic [ENTRY_W-1:0] sweep_free_entry,

    // JOBS FROM ndp_tcp
    input  logic job_valid,
    output logic job_ready,  // the table can look at a job this cycle
    input  logic job_take,   // the job is taken by the dispatcher
    input  job_t job,

    // PACKET TABLE
    output logic              hold_wr_valid,
    input  logic              hold_wr_ready,
    output job_t              hold_wr_job,
    output logic              rd_valid,
    input  logic              rd_grant,
    output logic [CELL_W-1:0] rd_handle,
    input  logic              rd_rsp_valid,
    input  job_t              rd_rsp_job,

    // RELEASES, FREES AND EVENTS
           ndp_hs_if.src reentry,
           ndp_hs_if.src disp_cmd,
    output logic         held_evt
);

  localparam int MAX_WAYS = WAYS - 1;  // ways of a set that held segments may pin

  // TABLE
  logic  [  OOO_DIRS-1:0]                      dir_valid;
  logic  [  OOO_DIRS-1:0]                      dir_freeing;
  logic  [  OOO_DIRS-1:0]                      dir_closed;  // freed by a close
  logic  [  OOO_DIRS-1:0][        ENTRY_W-1:0] dir_entry;
  logic  [  OOO_DIRS-1:0]                      dir_side;
  logic  [  OOO_DIRS-1:0][    OOO_COUNT_W-1:0] dir_count;
  logic  [  OOO_DIRS-1:0][    OOO_COUNT_W-1:0] dir_purge;  // heads covered by in-order data
  logic  [  OOO_DIRS-1:0]                      dir_purging;
  logic  [  OOO_DIRS-1:0][OOO_DIR_CELLS_W-1:0] dir_cells;
  logic  [  OOO_DIRS-1:0][         TIME_W-1:0] dir_stamp;
  held_t [  OOO_DIRS-1:0][       OOO_SEGS-1:0] list;
  logic  [OOO_POOL_W-1:0]                      held_cells;
  logic                                        cmd_free;

  function automatic logic [OOO_SPAN_W-1:0] job_span(input logic [LEN_W-1:0] pay_len,
                                                     input logic fin);
    logic [OOO_SPAN_W-1:0] span;
    span = OOO_SPAN_W'(pay_len) + OOO_SPAN_W'(fin);
    return (span == '0) ? OOO_SPAN_W'(1) : span;
  endfunction

  // STAGE AND REMOVALS SEEN BY THE LOOK-UP
  logic                s2_valid;
  job_t                s2_job;
  logic [OOO_DIRS-1:0] drain_pick;
  logic                drain_ready;
  logic [OOO_DIRS-1:0] release_pick;
  logic                release_take;

  // UPDATE REGISTER
  // The decision's outcome is applied to the table in the next cycle, the
  // update cycle, so the table enables never hang on the hold decision. The
  // decided job stays in s2_job through the update cycle, because the next
  // job is taken at its end at the earliest.
  logic                   upd_valid;  // a decision went in the previous cycle
  logic                   upd_insert;
  logic                   upd_alloc;
  logic                   upd_trims;
  logic                   upd_mark;
  logic                   upd_closes;
  logic [   OOO_DIRS-1:0] upd_target;  // own direction, or the free one allocated
  logic [   OOO_SEGS-1:0] upd_ahead;
  logic [   OOO_SEGS-1:0] upd_below;  // covered heads, counted in the update cycle
  logic [OOO_COUNT_W-1:0] upd_purge;
  logic [   OOO_DIRS-1:0] upd_close_set;  // kept only for a closing job
  logic [   OOO_DIRS-1:0] upd_hold;  // directions of the job's entry
  logic [   OOO_DIRS-1:0] upd_writes;  // directions whose list or flags the update writes
  logic [   OOO_DIRS-1:0] upd_marks;
  logic [   OOO_DIRS-1:0] upd_touch;
  logic [   OOO_DIRS-1:0] upd_opens;
  logic [  OOO_DIR_W-1:0] upd_index;

  // The held count is taken from the update register, a cycle after the
  // decision, so the decision never drives the unit's port.
  assign held_evt   = upd_insert;

  assign upd_opens  = (upd_insert && upd_alloc) ? upd_target : '0;
  assign upd_writes = ((upd_insert || upd_trims) ? upd_target : '0) | upd_close_set;
  assign upd_marks  = (upd_mark && !upd_trims) ? upd_target : '0;
  assign upd_touch  = upd_writes | upd_marks;
  assign upd_index = OOO_DIR_W'(onehot_index(64'(upd_target)));

  // LOOK-UP
  // A job is looked up only while the decision stage is empty, and a waiting
  // job is looked up again in every cycle. Each look-up sees the table as it
  // will stand at the start of the next cycle: the pending allocation counts
  // as valid, and a direction emptied by this cycle's release or drain counts
  // as free.
  logic [OOO_DIRS-1:0] look_dir;
  logic [OOO_DIRS-1:0] look_entry;
  logic [    WAYS-1:0] look_ways;
  logic [OOO_DIRS-1:0] look_free;
  logic                look_needed;
  logic [ ENTRY_W-1:0] look_job_entry;
  logic                look_job_dir;
  logic [OOO_DIRS-1:0] emptied;
  logic [OOO_DIRS-1:0] kept;
  logic [OOO_DIRS-1:0][ENTRY_W-1:0] kept_entry;
  logic [OOO_DIRS-1:0] kept_side;
  logic                drain;

  assign look_job_entry = s2_valid ? s2_job.entry : job.entry;
  assign look_job_dir   = s2_valid ? s2_job.dir : job.dir;

  always_comb begin
    for (int k = 0; k < OOO_DIRS; k++) begin
      emptied[k] = (dir_count[k] == OOO_COUNT_W'(1)) &&
          ((release_take && release_pick[k]) || (drain && drain_pick[k]));
      kept_entry[k] = upd_opens[k] ? s2_job.entry : dir_entry[k];
      kept_side[k] = upd_opens[k] ? s2_job.dir : dir_side[k];
    end
  end

  assign kept = (dir_valid & ~emptied) | upd_opens;

  always_comb begin
    look_ways = '0;
    for (int k = 0; k < OOO_DIRS; k++) begin
      look_entry[k] = kept[k] && (kept_entry[k] == look_job_entry);
      look_dir[k]   = look_entry[k] && (kept_side[k] == look_job_dir);
      if (kept[k] && (kept_entry[k][ENTRY_W-1:2] == look_job_entry[ENTRY_W-1:2])) begin
        look_ways[kept_entry[k][1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    look_free = '0;
    for (int k = OOO_DIRS - 1; k >= 0; k--) begin
      if (!kept[k]) begin
        look_free    = '0;
        look_free[k] = 1'b1;
      end
    end
  end

  assign look_needed = !job.pseudo && (job.hold || (|look_entry));

  always_comb begin
    for (int k = 0; k < OOO_DIRS; k++) begin
      dir_purging[k] = (dir_purge[k] != '0);
    end
  end

  // DECISION STAGE
  logic [OOO_DIRS-1:0] s2_dir;
  logic [OOO_DIRS-1:0] s2_entry;
  logic [    WAYS-1:0] s2_ways;
  logic [OOO_DIRS-1:0] s2_free;
  logic                s2_go;

  assign job_ready = !s2_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (job_take && job_valid && look_needed) begin
      s2_valid <= 1'b1;
    end else if (s2_go) begin
      s2_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_take && job_valid) begin
      s2_job <= job;
    end
    if ((job_take && job_valid) || s2_valid) begin
      s2_dir   <= look_dir;
      s2_entry <= look_entry;
      s2_ways  <= look_ways;
      s2_free  <= look_free;
    end
  end

  // HOLD-FREE REQUESTS
  // A request flags the held directions of its entry, which then expire like
  // timed-out ones once no mark is pending on them. A job of the entry in the
  // decision stage cancels the flags of both directions, because its hit
  // shows that the flow is not idle, and stops a free that they started. The
  // job waits that cycle and the drain pauses in it, so the job is decided
  // against what its direction still holds and no longer being freed. A
  // closing job cancels nothing, and a close is never stopped.
  logic                sweep_valid_q;
  logic [ ENTRY_W-1:0] sweep_entry_q;
  logic [OOO_DIRS-1:0] dir_swept;  // to be freed, or being freed, for a request
  logic [OOO_DIRS-1:0] sweep_cancel;
  logic [OOO_DIRS-1:0] sweep_stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_valid_q <= 1'b0;
    end else begin
      sweep_valid_q <= sweep_free_valid;
    end
    sweep_entry_q <= sweep_free_entry;
  end

  assign sweep_cancel = (s2_valid && !s2_job.closes) ? s2_entry : '0;
  assign sweep_stop   = sweep_cancel & dir_swept & dir_freeing & ~dir_closed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dir_swept <= '0;
    end else begin
      for (int k = 0; k < OOO_DIRS; k++) begin
        if (!dir_valid[k] || sweep_cancel[k]) begin
          dir_swept[k] <= 1'b0;
        end else if (sweep_valid_q && !dir_freeing[k] && (dir_entry[k] == sweep_entry_q)) begin
          dir_swept[k] <= 1'b1;
        end
      end
    end
  end

  // SELECTED DIRECTION
  logic  [      OOO_DIR_W-1:0] hit_index;
  logic                        matched;
  logic                        blocked;
  logic                        s2_wait;
  logic  [       OOO_DIRS-1:0] peer_pick;
  logic  [      OOO_DIR_W-1:0] peer_index;
  logic  [OOO_DIR_CELLS_W-1:0] own_cells;
  logic  [OOO_DIR_CELLS_W-1:0] peer_cells;
  held_t [       OOO_SEGS-1:0] cur_list;
  logic  [    OOO_COUNT_W-1:0] cur_count;

  assign matched    = |s2_dir;
  assign hit_index  = OOO_DIR_W'(onehot_index(64'(s2_dir)));
  assign cur_list   = list[hit_index];
  assign cur_count  = matched ? dir_count[hit_index] : '0;
  assign peer_pick  = s2_entry & ~s2_dir & dir_valid;
  assign peer_index = OOO_DIR_W'(onehot_index(64'(peer_pick)));
  assign own_cells  = matched ? dir_cells[hit_index] : '0;
  assign peer_cells = (|peer_pick) ? dir_cells[peer_index] : '0;

  assign blocked    = matched && dir_freeing[hit_index];

  // A job of an entry whose covered heads are still being freed waits, so the
  // drain never shifts a list that the job changes. A direction being freed
  // is left alone by every job, so the update never names one.
  assign s2_wait    = |(s2_entry & dir_purging) || (|sweep_stop);

  // HOLD
  held_t                         new_seg;
  logic    [               31:0] new_stop;
  logic    [       OOO_SEGS-1:0] overlap;
  logic    [       OOO_SEGS-1:0] ahead;
  logic    [       OOO_SEGS-1:0] occupied;
  logic                          new_way;
  logic    [                2:0] ways_pinned;
  logic    [       OOO_POOL_W:0] pool_sum;
  logic    [OOO_DIR_CELLS_W+1:0] entry_sum;
  reason_e                       hold_reason;

  assign new_seg.seq = s2_job.seq;
  assign new_seg.span = job_span(s2_job.pay_len, s2_job.flags[TCP_FIN]);
  assign new_seg.handle = s2_job.handle;
  assign new_seg.frame_len = s2_job.frame_len;
  assign new_seg.cells = s2_job.cells;
  assign new_seg.port = s2_job.port;
  assign new_seg.rst = s2_job.flags[TCP_RST];
  assign new_stop = new_seg.seq + 32'(new_seg.span);
  assign new_way = !s2_ways[s2_job.entry[1:0]];
  assign ways_pinned = 3'(s2_ways[0]) + 3'(s2_ways[1]) + 3'(s2_ways[2]) + 3'(s2_ways[3]);
  assign pool_sum = (OOO_POOL_W + 1)'(held_cells) + (OOO_POOL_W + 1)'(s2_job.cells);
  assign entry_sum      = (OOO_DIR_CELLS_W + 2)'(own_cells) + (OOO_DIR_CELLS_W + 2)'(peer_cells) +
                          (OOO_DIR_CELLS_W + 2)'(s2_job.cells);

  always_comb begin
    for (int s = 0; s < OOO_SEGS; s++) begin
      occupied[s] = (OOO_COUNT_W'(s) < cur_count);
      overlap[s] = occupied[s] && seq_lt(new_seg.seq, cur_list[s].seq + 32'(cur_list[s].span)) &&
          seq_lt(cur_list[s].seq, new_stop);
      ahead[s] = occupied[s] && seq_lt(cur_list[s].seq, new_seg.seq);
    end
  end

  always_comb begin
    hold_reason = RSN_NONE;
    if (blocked) begin
      hold_reason = RSN_OOO_TABLE;
    end else if (|overlap) begin
      hold_reason = RSN_OVERLAP;
    end else if (!matched && (!(|s2_free) || (new_way && (ways_pinned >= 3'(MAX_WAYS))))) begin
      hold_reason = RSN_OOO_TABLE;
    end else if (cur_count == OOO_COUNT_W'(OOO_SEGS)) begin
      hold_reason = RSN_OOO_TABLE;
    end else if (entry_sum > (OOO_DIR_CELLS_W + 2)'(OOO_ENTRY_CELLS)) begin
      hold_reason = RSN_OOO_TABLE;
    end else if (pool_sum > (OOO_POOL_W + 1)'(OOO_POOL_CELLS)) begin
      hold_reason = RSN_OOO_POOL;
    end
  end

  // COVER, RELEASE AND CLOSE
  // Only a job that moved N (data or FIN in order) can reach the table: a
  // retransmission ends at or below N, which is at or below every held
  // segment. Held segments that start before the job's end overlap it and
  // are freed, and the one that starts exactly at its end is released.
  logic [           31:0] job_end;
  logic                   moves;
  logic [   OOO_SEGS-1:0] below_end;
  logic [   OOO_SEGS-1:0] at_end;
  logic                   trims;
  logic                   release_mark;
  logic                   closing;

  assign job_end = s2_job.seq + 32'(s2_job.pay_len) + 32'(s2_job.flags[TCP_FIN]);
  assign moves   = (s2_job.pay_len != '0) || s2_job.flags[TCP_FIN];
  assign closing = s2_job.closes;

  always_comb begin
    for (int s = 0; s < OOO_SEGS; s++) begin
      below_end[s] = occupied[s] && seq_lt(cur_list[s].seq, job_end);
      at_end[s]    = occupied[s] && (cur_list[s].seq == job_end);
    end
  end

  always_comb begin
    upd_purge = '0;
    for (int s = 0; s < OOO_SEGS; s++) begin
      upd_purge = upd_purge + OOO_COUNT_W'(upd_below[s]);
    end
  end

  assign trims        = !s2_job.hold && !closing && matched && !blocked && moves && (|below_end);
  assign release_mark = !s2_job.hold && !closing && matched && !blocked && moves && (|at_end);

  // OUTPUT NEEDS
  logic drop_new;
  logic insert;

  assign drop_new = s2_job.hold && !closing && (hold_reason != RSN_NONE);
  assign insert = s2_job.hold && !closing && (hold_reason == RSN_NONE);
  assign s2_go = s2_valid && !s2_wait && (!drop_new || cmd_free) && (!insert || hold_wr_ready);
  assign hold_wr_valid = s2_valid && !s2_wait && insert;
  assign hold_wr_job = s2_job;

  // DRAIN
  // Freed directions and covered heads give back one segment a cycle from the
  // head. The drain gives the command register to a segment to be held
  // while it is decided, judged from registers, so the drain enable never
  // waits on the hold decision and the look-up forwards it exactly.
  logic  [ OOO_DIRS-1:0] drain_pending;
  logic  [OOO_DIR_W-1:0] drain_index;
  logic                  drain_last;
  logic                  hold_decides;
  /* verilator lint_off UNUSEDSIGNAL */
  held_t                 drain_seg;  // its sequence and span are not needed
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    drain_pick = '0;
    for (int k = OOO_DIRS - 1; k >= 0; k--) begin
      if (drain_pending[k]) begin
        drain_pick    = '0;
        drain_pick[k] = 1'b1;
      end
    end
  end

  assign drain_pending = dir_freeing | dir_purging;
  assign drain_index   = OOO_DIR_W'(onehot_index(64'(drain_pick)));
  assign drain_ready   = (|drain_pending) && cmd_free;
  assign hold_decides  = s2_valid && !s2_wait && s2_job.hold;
  assign drain         = drain_ready && !hold_decides && !(|sweep_stop);
  assign drain_last    = dir_count[drain_index] == OOO_COUNT_W'(1);
  assign drain_seg     = list[drain_index][0];

  // RELEASE
  // A job only marks its direction. The marked head leaves the table when
  // the read-back path is free and no job is in the decision stage, and never
  // from a direction that the pending update writes.
  logic  [ OOO_DIRS-1:0] dir_release;
  logic  [ OOO_DIRS-1:0] release_ready;
  logic  [OOO_DIR_W-1:0] release_index;
  logic                  release_last;
  /* verilator lint_off UNUSEDSIGNAL */
  held_t                 release_seg;  // only its handle and cells are needed
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  fetch_valid;
  logic  [   CELL_W-1:0] fetch_handle;
  logic                  reading;
  logic                  reentry_valid_q;

  // A mark alone is forwarded, so a gap filler's release can go in its update
  // cycle. The head is then the segment at the job's end, as nothing was
  // covered.
  assign release_ready = (dir_release | upd_marks) & dir_valid & ~dir_freeing & ~dir_purging &
                         ~upd_writes;

  always_comb begin
    release_pick = '0;
    for (int k = OOO_DIRS - 1; k >= 0; k--) begin
      if (release_ready[k]) begin
        release_pick    = '0;
        release_pick[k] = 1'b1;
      end
    end
  end

  assign release_index = OOO_DIR_W'(onehot_index(64'(release_pick)));
  assign release_take  = (|release_ready) && !s2_valid && !fetch_valid && !reading &&
                         !reentry_valid_q;
  assign release_last = dir_count[release_index] == OOO_COUNT_W'(1);
  assign release_seg = list[release_index][0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dir_release <= '0;
    end else begin
      for (int k = 0; k < OOO_DIRS; k++) begin
        if (release_take && release_pick[k]) begin
          dir_release[k] <= 1'b0;
        end else if (upd_trims && upd_target[k]) begin
          dir_release[k] <= upd_mark;
        end else if (upd_mark && upd_target[k]) begin
          dir_release[k] <= 1'b1;
        end else if (!dir_valid[k]) begin
          dir_release[k] <= 1'b0;
        end
      end
    end
  end

  // TIMEOUT
  // A timeout of the decided job's entry waits through the decision and
  // update cycles, because the update writes from what the decision read.
  logic [OOO_DIRS-1:0] expired;
  logic [OOO_DIRS-1:0] timeout_hold;
  logic [OOO_DIRS-1:0] timeout_set;

  assign timeout_hold = s2_valid ? s2_entry : (upd_valid ? upd_hold : '0);

  always_comb begin
    for (int k = 0; k < OOO_DIRS; k++) begin
      expired[k] = dir_valid[k] && !dir_freeing[k] &&
                   ((dir_swept[k] && !dir_release[k]) || ((now - dir_stamp[k]) > timeout));
    end
  end

  assign timeout_set = expired & ~timeout_hold;

  // UPDATE CAPTURE
  // Only the kind bits wait on the decision, and the rest is taken in every
  // cycle of the stage. The close set stands whether or not the close goes,
  // because releases wait anyway while the job stays in the stage, and that
  // keeps the decision off the release pick.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_valid  <= 1'b0;
      upd_insert <= 1'b0;
      upd_alloc  <= 1'b0;
      upd_trims  <= 1'b0;
      upd_mark   <= 1'b0;
      upd_closes <= 1'b0;
    end else begin
      upd_valid  <= s2_go;
      upd_insert <= s2_go && insert;
      upd_alloc  <= !matched;
      upd_trims  <= s2_go && trims;
      upd_mark   <= s2_go && release_mark;
      upd_closes <= s2_go && closing;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      upd_target    <= matched ? s2_dir : s2_free;
      upd_ahead     <= ahead;
      upd_below     <= below_end;
      upd_hold      <= s2_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_close_set <= '0;
    end else begin
      upd_close_set <= (s2_valid && closing) ? (s2_entry & dir_valid & ~dir_freeing) : '0;
    end
  end

  // TABLE UPDATE
  // Drains, releases, timeouts and the update touch different directions: a
  // drain only a freed or covered one, a release and a timeout never one that
  // the update writes.
  held_t [OOO_DIRS-1:0][OOO_SEGS-1:0] upd_list;

  // The list is sorted, so the segments before the new one form a prefix.

  always_comb begin
    for (int k = 0; k < OOO_DIRS; k++) begin
      for (int s = 0; s < OOO_SEGS; s++) begin
        if (upd_ahead[s]) begin
          upd_list[k][s] = list[k][s];
        end else if ((s == 0) || upd_ahead[s-1]) begin
          upd_list[k][s] = new_seg;
        end else begin
          upd_list[k][s] = list[k][s-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dir_valid   <= '0;
      dir_freeing <= '0;
      dir_closed  <= '0;
      dir_count   <= '0;
      dir_purge   <= '0;
      dir_cells   <= '0;
    end else begin
      for (int k = 0; k < OOO_DIRS; k++) begin
        if (drain && (drain_index == OOO_DIR_W'(k))) begin
          dir_count[k] <= dir_count[k] - OOO_COUNT_W'(1);
          dir_cells[k] <= dir_cells[k] - OOO_DIR_CELLS_W'(drain_seg.cells);
          if (dir_purging[k]) begin
            dir_purge[k] <= dir_purge[k] - OOO_COUNT_W'(1);
          end
          if (drain_last) begin
            dir_valid[k]   <= 1'b0;
            dir_freeing[k] <= 1'b0;
          end
        end else if (release_take && (release_index == OOO_DIR_W'(k))) begin
          dir_count[k] <= dir_count[k] - OOO_COUNT_W'(1);
          dir_cells[k] <= dir_cells[k] - OOO_DIR_CELLS_W'(release_seg.cells);
          if (release_last) begin
            dir_valid[k] <= 1'b0;
          end
        end else if (upd_insert && upd_target[k]) begin
          if (upd_alloc) begin
            dir_valid[k]   <= 1'b1;
            dir_freeing[k] <= 1'b0;
            dir_closed[k]  <= 1'b0;
            dir_count[k]   <= OOO_COUNT_W'(1);
            dir_purge[k]   <= '0;
            dir_cells[k]   <= OOO_DIR_CELLS_W'(s2_job.cells);
          end else begin
            dir_count[k] <= dir_count[k] + OOO_COUNT_W'(1);
            dir_cells[k] <= dir_cells[k] + OOO_DIR_CELLS_W'(s2_job.cells);
          end
        end else if (upd_trims && upd_target[k]) begin
          dir_purge[k] <= upd_purge;
        end else if (upd_closes && upd_close_set[k]) begin
          dir_freeing[k] <= 1'b1;
          dir_closed[k]  <= 1'b1;
        end else if (timeout_set[k]) begin
          dir_freeing[k] <= 1'b1;
        end
        if (sweep_stop[k]) begin
          dir_freeing[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < OOO_DIRS; k++) begin
      if ((drain && (drain_index == OOO_DIR_W'(k))) ||
          (release_take && (release_index == OOO_DIR_W'(k)))) begin
        for (int s = 0; s < OOO_SEGS - 1; s++) begin
          list[k][s] <= list[k][s+1];
        end
      end else if (upd_insert && upd_target[k]) begin
        list[k] <= upd_list[k];
        if (upd_alloc) begin
          dir_entry[k] <= s2_job.entry;
          dir_side[k]  <= s2_job.dir;
        end
      end
    end
  end

  // STAMP
  // An allocated direction is stamped at the edge at which it becomes valid.
  always_ff @(posedge clk) begin
    for (int k = 0; k < OOO_DIRS; k++) begin
      if ((release_take && release_pick[k]) || upd_opens[k]) begin
        dir_stamp[k] <= now;
      end
    end
  end

  // POOL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_cells <= '0;
    end else begin
      held_cells <= held_cells + (upd_insert ? OOO_POOL_W'(s2_job.cells) : '0) -
                    (release_take ? OOO_POOL_W'(release_seg.cells) : '0) -
                    (drain ? OOO_POOL_W'(drain_seg.cells) : '0);
    end
  end

  // FREE AND DROP COMMANDS
  logic       cmd_valid_q;
  frame_cmd_t cmd_q;

  assign cmd_free = !cmd_valid_q || disp_cmd.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_free) begin
      cmd_valid_q <= (s2_go && drop_new) || drain;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_free) begin
      cmd_q        <= '0;
      cmd_q.pinned <= 1'b1;
      if (s2_go && drop_new) begin
        cmd_q.handle    <= s2_job.handle;
        cmd_q.frame_len <= s2_job.frame_len;
        cmd_q.cells     <= s2_job.cells;
        cmd_q.port      <= s2_job.port;
        cmd_q.reason    <= hold_reason;
        cmd_q.entry     <= s2_job.entry;
      end else begin
        cmd_q.handle    <= drain_seg.handle;
        cmd_q.frame_len <= drain_seg.frame_len;
        cmd_q.cells     <= drain_seg.cells;
        cmd_q.port      <= drain_seg.port;
        if (dir_purging[drain_index]) begin
          cmd_q.reason <= drain_seg.rst ? RSN_RST_INEXACT : RSN_OVERLAP;
        end else if (dir_closed[drain_index]) begin
          cmd_q.reason <= RSN_CLOSED;
        end else begin
          cmd_q.reason <= RSN_OOO_TABLE;
        end
        cmd_q.entry <= dir_entry[drain_index];
      end
    end
  end

  assign disp_cmd.valid = cmd_valid_q;
  assign disp_cmd.data  = cmd_q;

  // RE-ENTRY
  // A released head is read back from the packet table and offered to
  // ndp_flow, one at a time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid     <= 1'b0;
      reading         <= 1'b0;
      reentry_valid_q <= 1'b0;
    end else begin
      if (release_take) begin
        fetch_valid <= 1'b1;
      end else if (rd_grant) begin
        fetch_valid <= 1'b0;
      end
      if (rd_grant) begin
        reading <= 1'b1;
      end else if (rd_rsp_valid) begin
        reading <= 1'b0;
      end
      if (rd_rsp_valid) begin
        reentry_valid_q <= 1'b1;
      end else if (reentry.ready) begin
        reentry_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (release_take) begin
      fetch_handle <= release_seg.handle;
    end
    if (rd_rsp_valid) begin
      reentry.data <= rd_rsp_job;
    end
  end

  assign rd_valid      = fetch_valid;
  assign rd_handle     = fetch_handle;
  assign reentry.valid = reentry_valid_q;

endmodule
