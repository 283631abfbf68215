// Rules of ndp_disp: one engine per direction, queue order and channel holds.
module ndp_disp_chk
  import ndp_pkg::*;
  import ndp_disp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SLOTS
    input logic [ENGINES-1:0]            slot_busy,
    input logic [ENGINES-1:0][DIR_W-1:0] slot_dir,

    // INTERNAL FIFOS
    input logic init_done,
    input logic job_valid,
    input logic job_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t job_data,  // only the direction, bucket, handle and hold flag are read
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ready_push,
    input logic ready_in_ready,
    input logic enq_push,
    input logic wr_in_ready,
    input logic rd_rsp_valid,
    input logic rd_tag_valid,
    input logic ld_rsp_valid,
    input logic ld_tag_valid,

    // PORTS
    input logic                   ptab_wr_valid,
    input logic                   ptab_wr_ready,
    input logic     [ CELL_W-1:0] ptab_wr_handle,
    input logic                   ptab_rd_valid,
    input logic                   ptab_rd_ready,
    input logic     [ CELL_W-1:0] ptab_rd_handle,
    input logic                   ld_valid,
    input logic                   ld_ready,
    input logic     [ENTRY_W-1:0] ld_entry,
    input logic                   st_valid,
    input logic                   st_ready,
    input logic     [ENTRY_W-1:0] st_entry,
    input logic     [ENGINES-1:0] cmd_valid,
    input logic     [ENGINES-1:0] cmd_ready,
    input eng_cmd_t               cmd           [ENGINES],
    input logic     [ENGINES-1:0] done_valid,
    input logic     [ENGINES-1:0] done_ready,
    input logic     [ENGINES-1:0] release_dir,

    // FRESH ENTRIES
    input logic               fill_valid,
    input logic [ENTRY_W-1:0] fill_entry,
    input logic               enq_gate,

    // PICK INDICES
    input logic                           rd_pick_load,
    input logic [$clog2(ENGINES + 1)-1:0] rd_pick_slot,
    input logic                           rd_done,
    input logic [$clog2(ENGINES + 1)-1:0] rd_done_slot,
    input logic                           ld_pick_load,
    input logic [             SLOT_W-1:0] ld_pick_slot,
    input logic                           ld_done,
    input logic [             SLOT_W-1:0] ld_done_slot,
    input logic                           st_pick_load,
    input logic [             SLOT_W-1:0] st_pick_slot,
    input logic                           st_done,
    input logic [             SLOT_W-1:0] st_done_slot,
    input logic                           wake_pick_load,
    input logic [           PSEUDO_W-1:0] wake_pick_slot,
    input logic                           wake_done,
    input logic [           PSEUDO_W-1:0] wake_done_slot
);

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  // ONE ENGINE PER DIRECTION
  for (genvar i = 0; i < ENGINES; i++) begin : g_pair_i
    for (genvar j = i + 1; j < ENGINES; j++) begin : g_pair_j
      a_one_holder :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !(slot_busy[i] && slot_busy[j] && (slot_dir[i] == slot_dir[j])));
    end
  end

  // ORDER BEHIND UNTRACKED JOBS
  // A tracked job that arrives while its direction has no job waiting or
  // on its way to an engine is ticketed with the untracked jobs accepted so
  // far on its bucket's pseudo-direction. Untracked jobs count as decided
  // when the engine that scanned them releases the pseudo-direction, after
  // their last verdict was taken. Wide counts keep the compare free of wrap.
  localparam int ORDER_W = 32;

  logic [ORDER_W-1:0] untracked_accepted[PSEUDO_DIRS];
  logic [ORDER_W-1:0] untracked_decided[PSEUDO_DIRS];
  logic [COUNT_W-1:0] dir_pending[DIRS];
  logic ticketed[CELLS];
  logic [ORDER_W-1:0] ticket[CELLS];
  logic [ORDER_W-1:0] period_jobs[ENGINES];
  logic [PSEUDO_W-1:0] period_pseudo[ENGINES];

  logic job_take;
  logic job_enq;  // taken into a queue, not held
  logic [DIR_W-1:0] job_dir;
  logic [PSEUDO_W-1:0] job_bucket;

  logic [ENGINES-1:0] cmd_take;
  logic job_dir_taken;  // a job of the same direction goes to an engine

  assign cmd_take = cmd_valid & cmd_ready;
  assign job_take = job_valid && job_ready;
  assign job_enq  = job_take && !job_data.hold;

  always_comb begin
    job_dir_taken = 1'b0;
    for (int e = 0; e < ENGINES; e++) begin
      job_dir_taken |= cmd_take[e] && (slot_dir[e] == job_dir);
    end
  end

  assign job_dir = job_dir_index(job_data.pseudo, job_data.entry, job_data.dir);
  always_comb begin
    job_bucket = flow_pseudo(job_data.flow_id);
    if (job_data.pseudo) begin
      job_bucket = job_data.entry[PSEUDO_W-1:0];
    end
  end

  // FRESH ENTRIES
  // An entry is fresh from its fill until the first ticketed job of it has
  // every untracked job before its ticket decided. Decided counts here run
  // ahead of the dispatcher's, so the bit is never clear here while set
  // there. An entry one of whose jobs went to an engine since its fill is
  // no longer fresh in any count, so its jobs must never wait.
  logic fresh_ref[CACHE_ENTRIES];
  logic ticket_open[CACHE_ENTRIES];
  logic [ORDER_W-1:0] entry_ticket[CACHE_ENTRIES];
  logic served[CACHE_ENTRIES];
  logic fresh_now;
  logic undecided_now;
  logic tracked_enq;

  assign tracked_enq = job_enq && !job_data.pseudo;
  assign undecided_now = untracked_accepted[job_bucket] != untracked_decided[job_bucket];
  assign fresh_now = fresh_ref[job_data.entry] &&
    !(ticket_open[job_data.entry] && untracked_decided[job_bucket] >= entry_ticket[job_data.entry]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CACHE_ENTRIES; i++) begin
        fresh_ref[i]   <= 1'b0;
        ticket_open[i] <= 1'b0;
        served[i]      <= 1'b0;
      end
    end else begin
      if (tracked_enq) begin
        if (!fresh_now) begin
          fresh_ref[job_data.entry] <= 1'b0;
        end else if (!ticket_open[job_data.entry]) begin
          ticket_open[job_data.entry]  <= 1'b1;
          entry_ticket[job_data.entry] <= untracked_accepted[job_bucket];
        end
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (cmd_take[e] && !cmd[e].job.pseudo) begin
          served[cmd[e].job.entry] <= 1'b1;
        end
      end
      if (fill_valid) begin
        fresh_ref[fill_entry]   <= 1'b1;
        ticket_open[fill_entry] <= 1'b0;
        served[fill_entry]      <= 1'b0;
      end
    end
  end

  a_fill_unqueued :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fill_valid |-> dir_pending[job_dir_index(1'b0, fill_entry, 1'b0)] == '0 &&
    dir_pending[job_dir_index(1'b0, fill_entry, 1'b1)] == '0 && !(tracked_enq && job_data.entry == fill_entry));

  a_fresh_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tracked_enq && fresh_now && undecided_now && dir_pending[job_dir] == '0 |-> enq_gate);

  a_served_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tracked_enq && served[job_data.entry] |-> !enq_gate);

  a_untracked_never_gated :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_enq && job_data.pseudo |-> !enq_gate);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PSEUDO_DIRS; p++) begin
        untracked_accepted[p] <= '0;
        untracked_decided[p]  <= '0;
      end
      for (int d = 0; d < DIRS; d++) begin
        dir_pending[d] <= '0;
      end
      for (int h = 0; h < CELLS; h++) begin
        ticketed[h] <= 1'b0;
      end
      for (int e = 0; e < ENGINES; e++) begin
        period_jobs[e] <= '0;
      end
    end else begin
      if (job_enq) begin
        if (job_data.pseudo) begin
          untracked_accepted[job_bucket] <= untracked_accepted[job_bucket] + ORDER_W'(1);
        end else begin
          ticketed[job_data.handle] <= (dir_pending[job_dir] == '0) && fresh_now;
          ticket[job_data.handle]   <= untracked_accepted[job_bucket];
        end
      end
      // At most one command a direction a cycle, as one engine holds it.
      for (int e = 0; e < ENGINES; e++) begin
        if (cmd_take[e] && !(job_enq && slot_dir[e] == job_dir)) begin
          dir_pending[slot_dir[e]] <= dir_pending[slot_dir[e]] - COUNT_W'(1);
        end
      end
      if (job_enq && !job_dir_taken) begin
        dir_pending[job_dir] <= dir_pending[job_dir] + COUNT_W'(1);
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (cmd_take[e] && cmd[e].job.pseudo) begin
          period_jobs[e]   <= period_jobs[e] + ORDER_W'(1);
          period_pseudo[e] <= cmd[e].job.entry[PSEUDO_W-1:0];
        end
        if (release_dir[e] && period_jobs[e] != '0) begin
          untracked_decided[period_pseudo[e]] <= untracked_decided[period_pseudo[e]] + period_jobs[e];
          period_jobs[e] <= '0;
        end
      end
    end
  end

  // ENGINE COMMANDS
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    eng_cmd_t engine_cmd;

    assign engine_cmd = cmd[e];

    // Held commands are compared with a registered copy.
    logic     held;
    eng_cmd_t held_cmd;

    always_ff @(posedge clk) begin
      held     <= rst_n && cmd_valid[e] && !cmd_ready[e];
      held_cmd <= engine_cmd;
    end

    a_cmd_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      held |-> cmd_valid[e] && (engine_cmd == held_cmd));

    a_cmd_dir :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_valid[e] |-> slot_busy[e] &&
      (job_dir_index(
        engine_cmd.job.pseudo, engine_cmd.job.entry, engine_cmd.job.dir
    ) == slot_dir[e]));

    a_fresh_starts :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_valid[e] && engine_cmd.job.fresh |-> engine_cmd.start);

    a_pseudo_ctx :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_valid[e] && engine_cmd.start && engine_cmd.job.pseudo |-> (engine_cmd.ctx == '0));

    a_done_ready :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      done_ready[e] |-> done_valid[e]);

    logic [PSEUDO_W-1:0] cmd_bucket;

    assign cmd_bucket = flow_pseudo(engine_cmd.job.flow_id);

    a_untracked_first :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_take[e] && !engine_cmd.job.pseudo && ticketed[engine_cmd.job.handle] |->
      untracked_decided[cmd_bucket] >= ticket[engine_cmd.job.handle]);
  end

  // ENGINE HOLDS
  // An engine holds a direction from the command that starts its period to
  // its release, and no other engine may start that direction meanwhile.
  logic [ENGINES-1:0]            holding;
  logic [ENGINES-1:0][DIR_W-1:0] held_dir;
  logic [ENGINES-1:0][DIR_W-1:0] cmd_dir;
  logic [ENGINES-1:0]            start_clear;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      cmd_dir[e] = job_dir_index(cmd[e].job.pseudo, cmd[e].job.entry, cmd[e].job.dir);
      start_clear[e] = !holding[e];
      for (int other = 0; other < ENGINES; other++) begin
        if (other != e) begin
          start_clear[e] &= !(holding[other] && held_dir[other] == cmd_dir[e]);
          start_clear[e] &= !(cmd_valid[other] && cmd[other].start && cmd_dir[other] == cmd_dir[e]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (release_dir[e]) begin
          holding[e] <= 1'b0;
        end
        if (cmd_take[e] && cmd[e].start) begin
          holding[e]  <= 1'b1;
          held_dir[e] <= cmd_dir[e];
        end
      end
    end
  end

  // ARRIVAL ORDER
  // The jobs of every direction reach the engines in the order the
  // dispatcher took them. Held jobs go to the out-of-order table instead.
  /* verilator lint_off BLKSEQ */
  logic [CELL_W-1:0] arrived[DIRS][$];
  logic [ENGINES-1:0] order_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < DIRS; d++) begin
        arrived[d].delete();
      end
    end else begin
      if (job_take && !job_data.hold) begin
        arrived[job_dir].push_back(job_data.handle);
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (cmd_take[e] && arrived[cmd_dir[e]].size() != 0) begin
          void'(arrived[cmd_dir[e]].pop_front());
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      order_ok[e] = (arrived[cmd_dir[e]].size() != 0) && (arrived[cmd_dir[e]][0] == cmd[e].job.handle);
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_hold_rules
    a_start_owner :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_valid[e] && cmd[e].start |-> start_clear[e]);

    a_period_owner :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_valid[e] && !cmd[e].start |-> holding[e] && (held_dir[e] == cmd_dir[e]));

    a_arrival_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_take[e] |-> order_ok[e]);
  end

  // QUEUE STATE AND FIFOS
  a_init_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) job_ready |-> init_done);

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ready_push |-> ready_in_ready);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) enq_push |-> wr_in_ready);

  a_rd_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rd_rsp_valid |-> rd_tag_valid);

  a_ld_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ld_rsp_valid |-> ld_tag_valid);

  // PORT HOLDS
  // The sampled rst_n keeps an attempt from starting at a reset edge, because
  // the disable can miss that edge and the reset withdraws the request.
  a_ptab_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && ptab_wr_valid && !ptab_wr_ready |=> ptab_wr_valid && $stable(
      ptab_wr_handle
  ));

  a_ptab_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && ptab_rd_valid && !ptab_rd_ready |=> ptab_rd_valid && $stable(
      ptab_rd_handle
  ));

  a_ld_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && ld_valid && !ld_ready |=> ld_valid && $stable(
      ld_entry
  ));

  a_st_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && st_valid && !st_ready |=> st_valid && $stable(
      st_entry
  ));

  // PICK INDICES
  // Every slot index that reads a request or marks a response names one of
  // the pick's requesters.
  a_rd_pick_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rd_pick_load |-> 32'(rd_pick_slot) < ENGINES + 1);

  a_rd_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rd_done |-> 32'(rd_done_slot) < ENGINES + 1);

  a_ld_pick_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ld_pick_load |-> 32'(ld_pick_slot) < ENGINES);

  a_ld_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ld_done |-> 32'(ld_done_slot) < ENGINES);

  a_st_pick_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    st_pick_load |-> 32'(st_pick_slot) < ENGINES);

  a_st_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    st_done |-> 32'(st_done_slot) < ENGINES);

  a_wake_pick_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    wake_pick_load |-> 32'(wake_pick_slot) < PSEUDO_DIRS);

  a_wake_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    wake_done |-> 32'(wake_done_slot) < PSEUDO_DIRS);

endmodule

bind ndp_disp ndp_disp_chk u_ndp_disp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_busy     (~slot_idle),
    .slot_dir      (slot_dir),
    .init_done     (init_done),
    .job_valid     (job.valid),
    .job_ready     (job.ready),
    .job_data      (job.data),
    .ready_push    (ready_push),
    .ready_in_ready(ready_in_ready),
    .enq_push      (enq_push),
    .wr_in_ready   (wr_in_ready),
    .rd_rsp_valid  (ptab.rsp_valid),
    .rd_tag_valid  (rd_tag_valid),
    .ld_rsp_valid  (sctx.ld_rsp_valid),
    .ld_tag_valid  (ld_tag_valid),
    .ptab_wr_valid (ptab.wr_valid),
    .ptab_wr_ready (ptab.wr_ready),
    .ptab_wr_handle(ptab.wr_handle),
    .ptab_rd_valid (ptab.rd_valid),
    .ptab_rd_ready (ptab.rd_ready),
    .ptab_rd_handle(ptab.rd_handle),
    .ld_valid      (sctx.ld_valid),
    .ld_ready      (sctx.ld_ready),
    .ld_entry      (sctx.ld_entry),
    .st_valid      (sctx.st_valid),
    .st_ready      (sctx.st_ready),
    .st_entry      (sctx.st_entry),
    .cmd_valid     (eng.cmd_valid),
    .cmd_ready     (eng.cmd_ready),
    .cmd           (eng.cmd),
    .done_valid    (eng.done_valid),
    .done_ready    (eng.done_ready),
    .release_dir   (eng.release_dir),
    .fill_valid    (fill_valid),
    .fill_entry    (fill_entry),
    .enq_gate      (q_req.gate),
    .rd_pick_load  (u_rd_pick.load),
    .rd_pick_slot  (u_rd_pick.pick_slot),
    .rd_done       (u_rd_pick.done_valid),
    .rd_done_slot  (u_rd_pick.done_slot),
    .ld_pick_load  (u_ld_pick.load),
    .ld_pick_slot  (u_ld_pick.pick_slot),
    .ld_done       (u_ld_pick.done_valid),
    .ld_done_slot  (u_ld_pick.done_slot),
    .st_pick_load  (u_st_pick.load),
    .st_pick_slot  (u_st_pick.pick_slot),
    .st_done       (u_st_pick.done_valid),
    .st_done_slot  (u_st_pick.done_slot),
    .wake_pick_load(u_order.u_wake_pick.load),
    .wake_pick_slot(u_order.u_wake_pick.pick_slot),
    .wake_done     (u_order.u_wake_pick.done_valid),
    .wake_done_slot(u_order.u_wake_pick.done_slot)
);
