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
    input logic job_ready,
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
    input logic     [ENGINES-1:0] done_ready
);

  // ONE ENGINE PER DIRECTION
  for (genvar i = 0; i < ENGINES; i++) begin : g_pair_i
    for (genvar j = i + 1; j < ENGINES; j++) begin : g_pair_j
      a_one_holder :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(slot_busy[i] && slot_busy[j] && (slot_dir[i] == slot_dir[j])));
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
    assert property (@(posedge clk) disable iff (!rst_n)
      held |-> cmd_valid[e] && (engine_cmd == held_cmd));

    a_cmd_dir :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid[e] |-> slot_busy[e] &&
      (job_dir_index(
        engine_cmd.job.pseudo, engine_cmd.job.entry, engine_cmd.job.dir
    ) == slot_dir[e]));

    a_fresh_starts :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid[e] && engine_cmd.job.fresh |-> engine_cmd.start);

    a_pseudo_ctx :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid[e] && engine_cmd.start && engine_cmd.job.pseudo |-> (engine_cmd.ctx == '0));

    a_done_ready :
    assert property (@(posedge clk) disable iff (!rst_n) done_ready[e] |-> done_valid[e]);
  end

  // QUEUE STATE AND FIFOS
  a_init_first :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> init_done);

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) ready_push |-> ready_in_ready);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) enq_push |-> wr_in_ready);

  a_rd_tag :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> rd_tag_valid);

  a_ld_tag :
  assert property (@(posedge clk) disable iff (!rst_n) ld_rsp_valid |-> ld_tag_valid);

  // PORT HOLDS
  a_ptab_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ptab_wr_valid && !ptab_wr_ready |=> ptab_wr_valid && $stable(
      ptab_wr_handle
  ));

  a_ptab_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ptab_rd_valid && !ptab_rd_ready |=> ptab_rd_valid && $stable(
      ptab_rd_handle
  ));

  a_ld_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ld_valid && !ld_ready |=> ld_valid && $stable(
      ld_entry
  ));

  a_st_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_valid && !st_ready |=> st_valid && $stable(
      st_entry
  ));

endmodule

bind ndp_disp ndp_disp_chk u_ndp_disp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_busy     (~slot_idle),
    .slot_dir      (slot_dir),
    .init_done     (init_done),
    .job_ready     (job.ready),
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
    .done_ready    (eng.done_ready)
);
