// Rules of the out-of-order table: order, caps, pins and one exit per segment.
module ndp_disp_ooo_chk
  import ndp_pkg::*;
  import ndp_disp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TABLE
    input logic  [  OOO_DIRS-1:0]                      dir_valid,
    input logic  [  OOO_DIRS-1:0]                      dir_freeing,
    input logic  [  OOO_DIRS-1:0]                      dir_closed,
    input logic  [  OOO_DIRS-1:0]                      dir_release,
    input logic  [  OOO_DIRS-1:0][        ENTRY_W-1:0] dir_entry,
    input logic  [  OOO_DIRS-1:0]                      dir_side,
    input logic  [  OOO_DIRS-1:0][    OOO_COUNT_W-1:0] dir_count,
    input logic  [  OOO_DIRS-1:0][    OOO_COUNT_W-1:0] dir_purge,
    input logic  [  OOO_DIRS-1:0][OOO_DIR_CELLS_W-1:0] dir_cells,
    input held_t [  OOO_DIRS-1:0][       OOO_SEGS-1:0] list,
    input logic  [OOO_POOL_W-1:0]                      held_cells,
    input logic  [  OOO_DIRS-1:0][         TIME_W-1:0] dir_stamp,
    input logic  [    TIME_W-1:0]                      now,

    // UPDATE REGISTER
    input logic                 upd_valid,
    input logic [ OOO_DIRS-1:0] upd_writes,
    input logic [ OOO_DIRS-1:0] upd_touch,
    input logic [ OOO_DIRS-1:0] upd_opens,
    input logic [ OOO_DIRS-1:0] timeout_set,
    input logic [OOO_DIR_W-1:0] drain_index,

    // HOLD-FREE REQUESTS
    input logic                sweep_valid,
    input logic [ ENTRY_W-1:0] sweep_entry,
    input logic [OOO_DIRS-1:0] entry_busy,    // a job of the entry being decided or written
    input logic [OOO_DIRS-1:0] entry_seen,    // a non-closing job of the entry in decision

    // LOOK-UP REGISTERS OF THE WAITING JOB
    input logic                      look_valid,
    input logic [       ENTRY_W-1:0] look_job_entry,
    input logic                      look_job_dir,
    input logic [      OOO_DIRS-1:0] look_dir,
    input logic [      OOO_DIRS-1:0] look_entry,
    input logic [          WAYS-1:0] look_ways,
    input logic [      OOO_DIRS-1:0] look_free,

    // SEGMENTS IN AND OUT
    input logic              take,
    input logic [CELL_W-1:0] take_handle,
    input logic              release_go,
    input logic [CELL_W-1:0] release_handle,
    input logic              drain,
    input logic [CELL_W-1:0] drain_handle,

    // RELEASE ORDER
    input logic                 mark_go,        // a job sets or moves its direction's mark
    input logic [OOO_DIR_W-1:0] mark_index,
    input logic [         31:0] mark_end,
    input logic [OOO_DIR_W-1:0] release_index,
    input logic [         31:0] release_seq,
    input logic                 reentry_ready,

    // OUTPUTS
    // Only the flags of the outputs are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       reentry_valid,
    input job_t       reentry_data,
    input logic       cmd_valid,
    input frame_cmd_t cmd_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  // SORTED WITHOUT OVERLAP
  logic unsorted;
  logic bad_count;

  always_comb begin
    unsorted  = 1'b0;
    bad_count = 1'b0;
    for (int k = 0; k < OOO_DIRS; k++) begin
      if (dir_valid[k]) begin
        if ((dir_count[k] == '0) || (dir_count[k] > OOO_COUNT_W'(OOO_SEGS))) begin
          bad_count = 1'b1;
        end
        for (int s = 1; s < OOO_SEGS; s++) begin
          if ((OOO_COUNT_W'(s) < dir_count[k]) && !seq_le(
                  list[k][s-1].seq + 32'(list[k][s-1].span), list[k][s].seq
              )) begin
            unsorted = 1'b1;
          end
        end
      end else if (dir_freeing[k]) begin
        bad_count = 1'b1;
      end
    end
  end

  a_sorted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !unsorted);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !bad_count);

  // THREE WAYS A SET
  logic too_many_ways;

  always_comb begin
    logic [WAYS-1:0] ways;
    too_many_ways = 1'b0;
    for (int k = 0; k < OOO_DIRS; k++) begin
      ways = '0;
      for (int j = 0; j < OOO_DIRS; j++) begin
        if (dir_valid[k] && dir_valid[j] &&
            (dir_entry[j][ENTRY_W-1:2] == dir_entry[k][ENTRY_W-1:2])) begin
          ways[dir_entry[j][1:0]] = 1'b1;
        end
      end
      if (ways == '1) begin
        too_many_ways = 1'b1;
      end
    end
  end

  a_three_ways :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !too_many_ways);

  // POOL
  logic [31:0] cells_sum;
  logic [31:0] segs_sum;

  always_comb begin
    cells_sum = '0;
    segs_sum  = '0;
    for (int k = 0; k < OOO_DIRS; k++) begin
      if (dir_valid[k]) begin
        segs_sum = segs_sum + 32'(dir_count[k]);
        for (int s = 0; s < OOO_SEGS; s++) begin
          if (OOO_COUNT_W'(s) < dir_count[k]) begin
            cells_sum = cells_sum + 32'(list[k][s].cells);
          end
        end
      end
    end
  end

  a_pool_cap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (32'(held_cells) == cells_sum) && (held_cells <= OOO_POOL_W'(OOO_POOL_CELLS)));

  // CELLS OF AN ENTRY
  // Each direction's count matches its list, the two directions of an entry
  // stay under the entry cap, and covered heads are within the list.
  logic bad_dir_cells;
  logic over_entry;
  logic bad_purge;

  always_comb begin
    logic [31:0] dir_sum;
    logic [31:0] entry_sum;
    bad_dir_cells = 1'b0;
    over_entry    = 1'b0;
    bad_purge     = 1'b0;
    for (int k = 0; k < OOO_DIRS; k++) begin
      dir_sum = '0;
      for (int s = 0; s < OOO_SEGS; s++) begin
        if (OOO_COUNT_W'(s) < dir_count[k]) begin
          dir_sum = dir_sum + 32'(list[k][s].cells);
        end
      end
      if (dir_valid[k] && (32'(dir_cells[k]) != dir_sum)) begin
        bad_dir_cells = 1'b1;
      end
      if (dir_valid[k] ? (dir_purge[k] > dir_count[k]) : (dir_purge[k] != '0)) begin
        bad_purge = 1'b1;
      end
      entry_sum = '0;
      for (int j = 0; j < OOO_DIRS; j++) begin
        if (dir_valid[k] && dir_valid[j] && (dir_entry[j] == dir_entry[k])) begin
          entry_sum = entry_sum + 32'(dir_cells[j]);
        end
      end
      if (entry_sum > 32'(OOO_ENTRY_CELLS)) begin
        over_entry = 1'b1;
      end
    end
  end

  a_dir_cells :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !bad_dir_cells);

  a_entry_cap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !over_entry);

  a_purge_in_list :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !bad_purge);

  // LOOK-UP CURRENT
  // The look-up registers of a job in the decision stage match a look-up of
  // the table as it stands in that cycle.
  logic [OOO_DIRS-1:0] now_dir;
  logic [OOO_DIRS-1:0] now_entry;
  logic [    WAYS-1:0] now_ways;
  logic [OOO_DIRS-1:0] now_free;

  always_comb begin
    now_ways = '0;
    now_free = '0;
    for (int k = 0; k < OOO_DIRS; k++) begin
      now_entry[k] = dir_valid[k] && (dir_entry[k] == look_job_entry);
      now_dir[k]   = now_entry[k] && (dir_side[k] == look_job_dir);
      if (dir_valid[k] && (dir_entry[k][ENTRY_W-1:2] == look_job_entry[ENTRY_W-1:2])) begin
        now_ways[dir_entry[k][1:0]] = 1'b1;
      end
    end
    for (int k = OOO_DIRS - 1; k >= 0; k--) begin
      if (!dir_valid[k]) begin
        now_free    = '0;
        now_free[k] = 1'b1;
      end
    end
  end

  a_lookup_current :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    look_valid |-> (look_dir == now_dir) && (look_entry == now_entry) &&
    (look_ways == now_ways) && (look_free == now_free));

  // UPDATE ALONE
  // Nothing else writes a direction between the decision and the end of its
  // update cycle, the update never names a direction being freed, and no
  // update is pending while a job is decided. A release may take the head
  // that a pending mark alone points at.
  a_update_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !(drain && upd_touch[drain_index]) && !(release_go && upd_writes[release_index]) &&
    ((timeout_set & upd_touch) == '0));

  a_update_not_freeing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ((upd_touch & dir_freeing) == '0) && ((upd_opens & dir_valid) == '0));

  a_update_between :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(upd_valid && look_valid));

  // An allocated direction is valid with the tick of its update cycle. The
  // sampled rst_n keeps an attempt from starting at a reset edge, which the
  // disable misses when rst_n rises right after that edge.
  a_alloc_stamped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && (upd_opens != '0) |=> ((dir_valid & $past(upd_opens)) == $past(upd_opens)) &&
    (dir_stamp[$past(onehot_index(64'(upd_opens)))] == $past(now)));

  // HOLD-FREE REQUESTS
  // A direction held for a request's entry, not being freed and not marked,
  // starts its free within the cycles its covered heads take to leave, unless
  // a job of the entry is decided meanwhile. A free ends only when its
  // direction is empty or when such a job stops a request's free.
  localparam int WAIT_W = $clog2(OOO_SEGS + 2);

  logic                              request_q;
  logic [ ENTRY_W-1:0]               request_entry_q;
  logic [OOO_DIRS-1:0]               due;
  logic [OOO_DIRS-1:0]               requested;  // free started by a request
  logic [OOO_DIRS-1:0][WAIT_W-1:0]   due_wait;
  logic [OOO_DIRS-1:0]               past_freeing;
  logic [OOO_DIRS-1:0]               past_stoppable;
  logic                              bad_stop;
  logic                              late_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q      <= 1'b0;
      due            <= '0;
      requested      <= '0;
      due_wait       <= '0;
      past_freeing   <= '0;
      past_stoppable <= '0;
    end else begin
      request_q      <= sweep_valid;
      past_freeing   <= dir_freeing & dir_valid;
      past_stoppable <= entry_seen & (requested | due) & ~dir_closed;
      for (int k = 0; k < OOO_DIRS; k++) begin
        if (!dir_valid[k] || entry_seen[k]) begin
          due[k]       <= 1'b0;
          requested[k] <= 1'b0;
        end else if (dir_freeing[k]) begin
          due[k]       <= 1'b0;
          requested[k] <= requested[k] || due[k];
        end else if (request_q && (dir_entry[k] == request_entry_q)) begin
          due[k] <= 1'b1;
        end
        if (!due[k] || dir_freeing[k] || !dir_valid[k] || entry_seen[k]) begin
          due_wait[k] <= '0;
        end else if (!entry_busy[k] && !dir_release[k]) begin
          due_wait[k] <= due_wait[k] + WAIT_W'(1);
        end
      end
    end
    request_entry_q <= sweep_entry;
  end

  always_comb begin
    bad_stop  = 1'b0;
    late_free = 1'b0;
    for (int k = 0; k < OOO_DIRS; k++) begin
      if (past_freeing[k] && dir_valid[k] && !dir_freeing[k] && !past_stoppable[k]) begin
        bad_stop = 1'b1;
      end
      if (due_wait[k] > WAIT_W'(OOO_SEGS)) begin
        late_free = 1'b1;
      end
    end
  end

  a_request_frees :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !late_free);

  a_free_stops :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !bad_stop);

  c_request_free :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (requested & dir_freeing) != '0);

  c_free_stopped :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (past_freeing & dir_valid & ~dir_freeing) != '0);

  // ONE EXIT PER SEGMENT
  // Each handle taken in is marked until it leaves by re-entry or on the
  // command channel; it can neither be taken twice nor leave unmarked.
  logic [CELLS-1:0] held;
  logic [     31:0] held_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (release_go) begin
        held[release_handle] <= 1'b0;
      end
      if (drain) begin
        held[drain_handle] <= 1'b0;
      end
      if (take) begin
        held[take_handle] <= 1'b1;
      end
    end
  end

  always_comb begin
    held_total = '0;
    for (int c = 0; c < CELLS; c++) begin
      held_total = held_total + 32'(held[c]);
    end
  end

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take |-> !held[take_handle]);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    release_go |-> held[release_handle]);

  a_drain_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drain |-> held[drain_handle]);

  a_exit_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !(release_go && drain && (release_handle == drain_handle)));

  a_held_total :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) held_total == segs_sum);

  // PINS KEPT
  // A held segment leaves with its pin and with no cells counted, whichever
  // way it leaves.
  a_cmd_pin :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cmd_valid |-> cmd_data.pinned && !cmd_data.counted && !cmd_data.bypass &&
    (cmd_data.reason inside {RSN_OOO_TABLE, RSN_OOO_POOL, RSN_OVERLAP, RSN_RST_INEXACT, RSN_CLOSED}));

  a_reentry_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    reentry_valid |-> reentry_data.hold && !reentry_data.counted && !reentry_data.pseudo);

  // RELEASE ORDER AND EXIT
  // A marked head starts where the marking job ended, which is its
  // direction's N, and no other segment of the direction starts before it.
  // Releases go one at a time, each after the previous one re-entered, and a
  // released segment has left the table by the next cycle.
  logic [OOO_DIRS-1:0][31:0] marked_end;
  logic                      release_first;
  logic                      reentry_open;
  logic [  CELL_W-1:0]       release_past_handle;
  logic [OOO_DIR_W-1:0]      release_past_index;
  logic [OOO_COUNT_W-1:0]    release_past_count;
  logic                      release_present;

  always_ff @(posedge clk) begin
    if (mark_go) begin
      marked_end[mark_index] <= mark_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reentry_open <= 1'b0;
    end else begin
      if (release_go) begin
        reentry_open <= 1'b1;
      end else if (reentry_valid && reentry_ready) begin
        reentry_open <= 1'b0;
      end
    end
    release_past_handle <= release_handle;
    release_past_index  <= release_index;
    release_past_count  <= dir_count[release_index];
  end

  always_comb begin
    release_first   = 1'b1;
    release_present = 1'b0;
    for (int s = 1; s < OOO_SEGS; s++) begin
      if ((OOO_COUNT_W'(s) < dir_count[release_index]) &&
          !seq_lt(release_seq, list[release_index][s].seq)) begin
        release_first = 1'b0;
      end
    end
    for (int k = 0; k < OOO_DIRS; k++) begin
      for (int s = 0; s < OOO_SEGS; s++) begin
        if (dir_valid[k] && (OOO_COUNT_W'(s) < dir_count[k]) &&
            (list[k][s].handle == release_past_handle)) begin
          release_present = 1'b1;
        end
      end
    end
  end

  a_release_at_mark :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    release_go |-> release_seq == ((mark_go && (mark_index == release_index)) ?
                                   mark_end : marked_end[release_index]));

  a_release_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_go |-> release_first);

  a_release_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_go |-> !reentry_open);

  a_release_leaves :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && release_go |=> !release_present &&
    (dir_count[release_past_index] == release_past_count - OOO_COUNT_W'(1)));

endmodule

bind ndp_disp_ooo ndp_disp_ooo_chk u_ndp_disp_ooo_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .dir_valid     (dir_valid),
    .dir_freeing   (dir_freeing),
    .dir_closed    (dir_closed),
    .dir_release   (dir_release),
    .dir_entry     (dir_entry),
    .dir_side      (dir_side),
    .look_valid    (s2_valid),
    .look_job_entry(s2_job.entry),
    .look_job_dir  (s2_job.dir),
    .look_dir      (s2_dir),
    .look_entry    (s2_entry),
    .look_ways     (s2_ways),
    .look_free     (s2_free),
    .dir_count     (dir_count),
    .dir_purge     (dir_purge),
    .dir_cells     (dir_cells),
    .list          (list),
    .held_cells    (held_cells),
    .dir_stamp     (dir_stamp),
    .now           (now),
    .upd_valid     (upd_valid),
    .upd_writes    (upd_writes & {OOO_DIRS{upd_valid}}),
    .upd_touch     (upd_touch & {OOO_DIRS{upd_valid}}),
    .upd_opens     (upd_opens),
    .timeout_set   (timeout_set),
    .drain_index   (drain_index),
    .sweep_valid   (sweep_free_valid),
    .sweep_entry   (sweep_free_entry),
    .entry_busy    (timeout_hold),
    .entry_seen    (sweep_cancel),
    .take          (upd_insert),
    .take_handle   (s2_job.handle),
    .release_go    (release_take),
    .release_handle(release_seg.handle),
    .drain         (drain),
    .drain_handle  (drain_seg.handle),
    .mark_go       (upd_trims || upd_mark),
    .mark_index    (upd_index),
    .mark_end      (job_end),
    .release_index (release_index),
    .release_seq   (release_seg.seq),
    .reentry_ready (reentry.ready),
    .reentry_valid (reentry.valid),
    .reentry_data  (reentry.data),
    .cmd_valid     (disp_cmd.valid),
    .cmd_data      (disp_cmd.data)
);
