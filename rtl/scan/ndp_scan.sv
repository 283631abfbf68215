// Scan engine array with its table copies, read arbiter and verdict queue.
module ndp_scan
  import ndp_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared bundle, generation, start state and halt used here
    input  cfg_t              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           ndp_eng_if.scan    eng,
           ndp_pbuf_rd_if.src pbuf_rd,
           ndp_hs_if.src      verdict,
           ndp_tab_if.scan    tab,
    output logic              restart_evt
);

  localparam int ACCEPT_ADDR_W = $clog2(IMG_ACCEPT_BEATS);
  localparam int MLIST_ADDR_W = $clog2(IMG_MLIST_BEATS);
  localparam int CMAP_LANE_W = $clog2(KEEP_W);
  localparam int VERDICT_DEPTH = 4;
  localparam int VERDICT_W = $bits(verdict_t);
  localparam int VQ_W = VERDICT_W + 1;
  localparam int VQ_COUNT_W = $clog2(VERDICT_DEPTH + 1);

  typedef struct packed {
    verdict_t verdict;
    logic     gen_restart;
  } queued_verdict_t;

  // TABLE WRITES
  logic                                             wr_valid;
  tab_sel_e                                         wr_sel;
  logic            [             11:0]              wr_index;
  logic            [       DATA_W-1:0]              wr_data;
  logic                                             row_we;
  logic                                             accept_we;
  logic                                             mlist_we;
  logic                                             cmap_we;
  logic            [            255:0][CLASS_W-1:0] cmap_next;  // staged class map

  // PAUSE AND SWAP
  logic                                             pause;
  logic                                             bank;
  logic            [      ENGINES-1:0]              engine_halted;
  /* verilator lint_off UNUSEDSIGNAL */  // decisions kept for the bound checker
  logic            [      ENGINES-1:0]              engine_decide;
  /* verilator lint_on UNUSEDSIGNAL */

  // ENGINE TABLE PORTS
  logic            [      ENGINES-1:0]              row_re;
  logic            [      STATE_W-1:0]              row_addr                       [ENGINES];
  logic            [       DATA_W-1:0]              row_rdata                      [ENGINES];
  logic            [      ENGINES-1:0]              accept_re;
  logic            [ACCEPT_ADDR_W-1:0]              accept_addr                    [ENGINES];
  logic            [       DATA_W-1:0]              accept_rdata                   [ENGINES];
  logic            [      ENGINES-1:0]              mlist_re;
  logic            [ MLIST_ADDR_W-1:0]              mlist_addr                     [ENGINES];
  logic            [       DATA_W-1:0]              mlist_rdata                    [ENGINES];

  // READ REQUESTS
  logic            [      ENGINES-1:0]              rd_req_valid;
  logic            [      ENGINES-1:0]              rd_req_ready;
  logic            [       CELL_W-1:0]              rd_req_cell                    [ENGINES];
  logic            [              1:0]              rd_req_beat                    [ENGINES];
  logic            [      ENGINES-1:0]              rd_grant;
  logic                                             rd_load;
  logic            [       CELL_W-1:0]              rd_cell_mux;
  logic            [              1:0]              rd_beat_mux;
  logic            [     ENGINE_W-1:0]              rd_tag_mux;

  // READ RESPONSES
  logic                                             rsp_valid;
  logic            [     ENGINE_W-1:0]              rsp_tag;
  logic            [       DATA_W-1:0]              rsp_data;
  logic            [       CELL_W-1:0]              rsp_next;
  logic            [      ENGINES-1:0]              rsp_hit;

  // VERDICTS
  logic            [      ENGINES-1:0]              out_valid;
  logic            [      ENGINES-1:0]              out_ready;
  verdict_t                                         out_verdict                    [ENGINES];
  logic            [      ENGINES-1:0]              out_gen_restart;
  logic            [      ENGINES-1:0]              vq_req;
  logic            [      ENGINES-1:0]              vq_grant;
  logic                                             vq_held;
  logic            [      ENGINES-1:0]              vq_held_grant;
  logic                                             vq_in_valid;
  logic                                             vq_in_ready;
  logic            [    VERDICT_W-1:0]              vq_bits;
  logic                                             vq_gen_restart;
  queued_verdict_t                                  vq_in;
  queued_verdict_t                                  vq_out;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy kept for the bound checker
  logic            [   VQ_COUNT_W-1:0]              vq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // TABLE WRITES
  // Registered once here because the data fans out to every copy and engine.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= tab.wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tab.wr_valid) begin
      wr_sel   <= tab.wr_sel;
      wr_index <= tab.wr_index;
      wr_data  <= tab.wr_data;
    end
  end

  assign row_we    = wr_valid && (wr_sel == TW_ROW);
  assign accept_we = wr_valid && (wr_sel == TW_ACCEPT);
  assign mlist_we  = wr_valid && (wr_sel == TW_MLIST);
  assign cmap_we   = wr_valid && (wr_sel == TW_CMAP);

  // The class map is staged here once for every engine, and each engine
  // copies it into its own map at the swap.
  always_ff @(posedge clk) begin
    if (cmap_we) begin
      for (int lane = 0; lane < KEEP_W; lane++) begin
        cmap_next[{wr_index[1:0], CMAP_LANE_W'(lane)}] <= wr_data[lane*8+:CLASS_W];
      end
    end
  end

  // PAUSE AND SWAP
  // Every engine stops at a byte boundary, and the tables are released to the
  // loader once none of them reads a table. The accept table and match list
  // are written into the bank not in use and the class map into its staging
  // copy, and the swap pulse of a pause makes them active.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause      <= 1'b0;
      tab.paused <= 1'b0;
      bank       <= 1'b0;
    end else begin
      pause      <= tab.pause_req;
      tab.paused <= pause && tab.pause_req && (&engine_halted);
      if (tab.swap && tab.paused) begin
        bank <= !bank;
      end
    end
  end

  // TABLE COPIES
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    ndp_scan_table #(
        .ACCEPT_ADDR_W(ACCEPT_ADDR_W),
        .MLIST_ADDR_W (MLIST_ADDR_W)
    ) u_table (
        .clk         (clk),
        .bank        (bank),
        .row_we      (row_we),
        .accept_we   (accept_we),
        .mlist_we    (mlist_we),
        .wr_index    (wr_index),
        .wr_data     (wr_data),
        .row_re      (row_re[2*copy+:2]),
        .row_addr    (row_addr[2*copy+:2]),
        .row_rdata   (row_rdata[2*copy+:2]),
        .accept_re   (accept_re[2*copy+:2]),
        .accept_addr (accept_addr[2*copy+:2]),
        .accept_rdata(accept_rdata[2*copy+:2]),
        .mlist_re    (mlist_re[2*copy+:2]),
        .mlist_addr  (mlist_addr[2*copy+:2]),
        .mlist_rdata (mlist_rdata[2*copy+:2])
    );
  end

  // ENGINES
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    ndp_scan_engine #(
        .ACCEPT_ADDR_W(ACCEPT_ADDR_W),
        .MLIST_ADDR_W (MLIST_ADDR_W)
    ) u_engine (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_generation (cfg.generation),
        .cfg_start_state(cfg.start_state),
        .cfg_scan_halted(cfg.scan_halted),
        .cmd_valid      (eng.cmd_valid[engine]),
        .cmd_ready      (eng.cmd_ready[engine]),
        .cmd            (eng.cmd[engine]),
        .done_valid     (eng.done_valid[engine]),
        .done_ready     (eng.done_ready[engine]),
        .done_ctx       (eng.done_ctx[engine]),
        .release_dir    (eng.release_dir[engine]),
        .pause          (pause),
        .halted         (engine_halted[engine]),
        .decide         (engine_decide[engine]),
        .rd_req_valid   (rd_req_valid[engine]),
        .rd_req_ready   (rd_req_ready[engine]),
        .rd_req_cell    (rd_req_cell[engine]),
        .rd_req_beat    (rd_req_beat[engine]),
        .rd_rsp_valid   (rsp_hit[engine]),
        .rd_rsp_data    (rsp_data),
        .rd_rsp_next    (rsp_next),
        .cmap_load      (tab.swap && tab.paused),
        .cmap_next      (cmap_next),
        .row_re         (row_re[engine]),
        .row_addr       (row_addr[engine]),
        .row_rdata      (row_rdata[engine]),
        .accept_re      (accept_re[engine]),
        .accept_addr    (accept_addr[engine]),
        .accept_rdata   (accept_rdata[engine]),
        .mlist_re       (mlist_re[engine]),
        .mlist_addr     (mlist_addr[engine]),
        .mlist_rdata    (mlist_rdata[engine]),
        .out_valid      (out_valid[engine]),
        .out_ready      (out_ready[engine]),
        .out_verdict    (out_verdict[engine]),
        .out_gen_restart(out_gen_restart[engine])
    );
  end

  // READ ARBITER
  assign rd_load = !pbuf_rd.req_valid || pbuf_rd.req_ready;

  ndp_rr_arb #(
      .N(ENGINES)
  ) u_rd_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rd_req_valid),
      .advance(rd_load),
      .grant  (rd_grant)
  );

  assign rd_req_ready = rd_grant & {ENGINES{rd_load}};

  always_comb begin
    rd_cell_mux = '0;
    rd_beat_mux = '0;
    rd_tag_mux  = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      rd_cell_mux |= rd_req_cell[engine] & {CELL_W{rd_grant[engine]}};
      rd_beat_mux |= rd_req_beat[engine] & {2{rd_grant[engine]}};
      rd_tag_mux |= ENGINE_W'(unsigned'(engine)) & {ENGINE_W{rd_grant[engine]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pbuf_rd.req_valid <= 1'b0;
    end else if (rd_load) begin
      pbuf_rd.req_valid <= |rd_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_load && (|rd_req_valid)) begin
      pbuf_rd.req_cell <= rd_cell_mux;
      pbuf_rd.req_beat <= rd_beat_mux;
      pbuf_rd.req_tag  <= rd_tag_mux;
    end
  end

  // READ RESPONSES
  // Registered before the broadcast to the engines.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= pbuf_rd.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pbuf_rd.rsp_valid) begin
      rsp_tag  <= pbuf_rd.rsp_tag;
      rsp_data <= pbuf_rd.rsp_data;
      rsp_next <= pbuf_rd.rsp_next;
    end
  end

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      rsp_hit[engine] = rsp_valid && (rsp_tag == ENGINE_W'(unsigned'(engine)));
    end
  end

  // VERDICT QUEUE
  // A stalled offer keeps its engine as the only request, so a verdict that
  // arrives meanwhile cannot take the grant and change the FIFO input.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vq_held       <= 1'b0;
      vq_held_grant <= '0;
    end else begin
      vq_held       <= vq_in_valid && !vq_in_ready;
      vq_held_grant <= vq_grant;
    end
  end

  assign vq_req = vq_held ? vq_held_grant : out_valid;

  ndp_rr_arb #(
      .N(ENGINES)
  ) u_vq_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (vq_req),
      .advance(vq_in_ready),
      .grant  (vq_grant)
  );

  assign out_ready   = vq_grant & {ENGINES{vq_in_ready}};
  assign vq_in_valid = |vq_req;

  always_comb begin
    vq_bits        = '0;
    vq_gen_restart = 1'b0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      vq_bits |= {out_verdict[engine]} & {VERDICT_W{vq_grant[engine]}};
      vq_gen_restart |= out_gen_restart[engine] & vq_grant[engine];
    end
  end

  assign vq_in.verdict     = vq_bits;
  assign vq_in.gen_restart = vq_gen_restart;

  ndp_fifo #(
      .WIDTH(VQ_W),
      .DEPTH(VERDICT_DEPTH)
  ) u_verdicts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vq_in_valid),
      .in_ready (vq_in_ready),
      .in_data  (vq_in),
      .out_valid(verdict.valid),
      .out_ready(verdict.ready),
      .out_data (vq_out),
      .count    (vq_count)
  );

  assign verdict.data = vq_out.verdict;

  // RESTART EVENTS
  // A generation restart is counted when its first verdict leaves the queue,
  // one a cycle, to avoid losing one of two engines restarting together.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_evt <= 1'b0;
    end else begin
      restart_evt <= verdict.valid && verdict.ready && vq_out.gen_restart;
    end
  end

endmodule
