// Record store of the context cache and the lookup result stage.
module ndp_flow_store
  import ndp_pkg::*;
  import ndp_flow_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [STATE_W-1:0] start_state,
    input logic [  GEN_W-1:0] generation,

    // COMMANDS FROM THE SET PIPELINE
    input  logic       cmd_valid,
    input  cmd_t       cmd,
    output logic [2:0] cmd_space,

    // TCP PART WRITES
    input  logic    tcp_valid,
    output logic    tcp_ready,
    input  tcp_wr_t tcp_data,

    // SCAN PART PORT
           ndp_sctx_if.dst               sctx,
    output logic                         st_dirty_en,
    output logic           [ENTRY_W-1:0] st_dirty_entry,

    // FILLED RECORDS
    output logic                rec_re,
    output logic [  MSHR_W-1:0] rec_ridx,
    input  logic [RECORD_W-1:0] rec_rdata,
    input  logic [1:0][31:0]    rec_ends,
    output logic                merge_re,
    output logic [    WB_W-1:0] merge_slot,
    input  logic                merge_ready,
    input  logic [RECORD_W-1:0] merge_rdata,
    input  logic [1:0][31:0]    merge_ends,

    // VICTIM ENDS FROM NDP_ACT
    output logic                ends_req_valid,
    input  logic                ends_req_ready,
    output logic [ ENTRY_W-1:0] ends_req_entry,
    input  logic                ends_rsp_valid,
    input  ends_rsp_t           ends_rsp,

    // VICTIM RECORDS
    output logic                 wb_rec_valid,
    output logic      [WB_W-1:0] wb_rec_slot,
    output tcp_ctx_t             wb_rec_tcp,
    output scan_ctx_t            wb_rec_scan,
    output ends_rsp_t            wb_rec_ends,

    // ENTRY FILLED
    output logic  fill_valid,
    output fill_t fill,

    // LOOKUP RESULTS
    output logic    out_valid,
    input  logic    out_ready,
    output lookup_t out_data,

    output logic idle
);

  localparam int CMD_DEPTH = 6;  // room for the commands behind a fill that waits for ndp_act
  localparam int OUT_DEPTH = 2;

  // COMMAND QUEUE
  logic                      head_valid;
  logic                      head_ready;
  cmd_t                      head;
  logic        [        2:0] cmd_count;
  logic                      cmd_ready;
  logic                      from_record;  // the fill takes a stored record

  // VICTIM ENDS
  logic                      query_push;
  logic                      query_ready;
  logic                      answer_ready;
  logic                      answer_valid;
  ends_rsp_t                 answer;
  ends_rsp_t                 answer_q;
  logic                      answer_pop;
  logic        [        2:0] query_count;
  logic        [        2:0] answer_count;

  // BANKS
  logic                      tcp_en;
  logic                      tcp_we;
  logic        [ENTRY_W-1:0] tcp_addr;
  tcp_ctx_t                  tcp_wdata;
  tcp_ctx_t                  tcp_rdata;
  logic                      state_en;
  logic                      state_we;
  flow_state_e               state_wdata;
  logic        [        1:0] state_rdata;
  logic        [        1:0] scan_en;
  logic        [        1:0] scan_we;
  logic        [ENTRY_W-1:0] scan_addr                                      [        2];
  scan_dir_t                 scan_wdata                                     [        2];
  scan_dir_t                 scan_rdata                                     [        2];

  // SEQUENCING
  logic                      tcp_fire;
  logic                      st_fire;
  logic                      ld_fire;
  logic                      fill_read;
  logic                      out_issue;
  logic                      fill_write;
  logic                      fill_bank;      // copy of fill_write for the bank selects
  cmd_t                      fill_q;
  logic                      result_valid;
  cmd_t                      result_q;
  logic                      ld_pending;
  logic                      ld_dir_q;
  record_t                   fill_record;
  scan_dir_t                 fresh_scan;
  logic        [        1:0] out_count;
  logic                      out_pop;
  lookup_t                   out_slot                                       [OUT_DEPTH];
  lookup_t                   result_data;

  // Cell counts of tcp_wr are kept in the set pipeline, a fill uses only its
  // own fields of the command, and the credit check in the set pipeline keeps
  // the command queue, and with it the query and answer queues, from
  // overflowing.
  /* verilator lint_off UNUSEDSIGNAL */
  tcp_wr_t                   unused_tcp;
  cmd_t                      unused_fill;
  cmd_t                      unused_result;
  record_t                   unused_record;
  logic                      unused_cmd_ready;
  logic        [        7:0] unused_query;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_tcp       = tcp_data;
  assign unused_fill      = fill_q;
  assign unused_result    = result_q;
  assign unused_record    = fill_record;
  assign unused_cmd_ready = cmd_ready;
  assign unused_query     = {query_ready, answer_ready, query_count, answer_count};

  ndp_fifo #(
      .WIDTH($bits(cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_valid),
      .in_ready (cmd_ready),
      .in_data  (cmd),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .count    (cmd_count)
  );

  assign cmd_space = 3'(CMD_DEPTH) - cmd_count;

  // VICTIM ENDS QUERY
  // Each install with a valid victim asks ndp_act for the victim's ends as
  // its command is queued. The fill is read only once the answer is in, so
  // ndp_act answers before it sees the fill of the new flow. Queries and
  // answers stay in command order, one per queued command at most.
  assign query_push = cmd_valid && cmd.fill && cmd.wb_en;

  ndp_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(CMD_DEPTH)
  ) u_query_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (query_push),
      .in_ready (query_ready),
      .in_data  (cmd.entry),
      .out_valid(ends_req_valid),
      .out_ready(ends_req_ready),
      .out_data (ends_req_entry),
      .count    (query_count)
  );

  ndp_fifo #(
      .WIDTH($bits(ends_rsp_t)),
      .DEPTH(CMD_DEPTH)
  ) u_answer_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ends_rsp_valid),
      .in_ready (answer_ready),
      .in_data  (ends_rsp),
      .out_valid(answer_valid),
      .out_ready(answer_pop),
      .out_data (answer),
      .count    (answer_count)
  );

  assign answer_pop = fill_read && head.wb_en;

  // PORT PRIORITY
  // A fill takes every bank for its write cycle, then tcp_wr and scan stores
  // come first, then the command queue, then scan loads.
  assign tcp_ready = !fill_write;
  assign tcp_fire = tcp_valid && tcp_ready;
  assign sctx.st_ready = !fill_write;
  assign st_fire = sctx.st_valid && sctx.st_ready;
  assign out_pop = out_valid && out_ready;

  always_comb begin
    fill_read = 1'b0;
    out_issue = 1'b0;
    if (head_valid && !fill_write) begin
      if (head.fill) begin
        fill_read = !tcp_fire && !st_fire && (head.kind != FILL_MERGE || merge_ready) &&
                    (!head.wb_en || answer_valid);
      end else begin
        out_issue = !tcp_fire &&
                    ({1'b0, out_count} - {2'b00, out_pop} + {2'b00, result_valid}) < 3'(OUT_DEPTH);
      end
    end
  end

  assign head_ready         = fill_read || out_issue;
  assign sctx.ld_ready      = !fill_write && !fill_read && !(st_fire && sctx.st_dir == sctx.ld_dir);
  assign ld_fire            = sctx.ld_valid && sctx.ld_ready;
  assign rec_re             = fill_read && head.kind == FILL_FOUND;
  assign rec_ridx           = head.mshr;
  assign merge_re           = fill_read && head.kind == FILL_MERGE;
  assign merge_slot         = head.merge_slot;

  // BANK CONTROL
  assign fresh_scan.rec     = '0;
  assign fresh_scan.point   = make_point(start_state, generation, fill_q.kind == FILL_PICKUP);
  assign fresh_scan.blocked = 1'b0;
  assign fill_record        = record_t'((fill_q.kind == FILL_MERGE) ? merge_rdata : rec_rdata);
  assign from_record        = fill_q.kind inside {FILL_FOUND, FILL_MERGE};

  always_comb begin
    tcp_en   = 1'b0;
    tcp_we   = 1'b0;
    state_en = 1'b0;
    state_we = 1'b0;
    if (fill_write) begin
      tcp_en   = 1'b1;
      tcp_we   = 1'b1;
      state_en = 1'b1;
      state_we = 1'b1;
    end else if (tcp_fire) begin
      tcp_en   = tcp_data.ctx_en;
      tcp_we   = 1'b1;
      state_en = tcp_data.state_en;
      state_we = 1'b1;
    end else if (fill_read || (out_issue && head.read_ctx)) begin
      tcp_en   = 1'b1;
      state_en = 1'b1;
    end
  end

  always_comb begin
    tcp_addr    = head.entry;
    tcp_wdata   = tcp_data.ctx;
    state_wdata = tcp_data.state;
    if (fill_bank) begin
      tcp_addr    = fill_q.entry;
      tcp_wdata   = from_record ? fill_record.tcp : '0;
      state_wdata = fill_q.state;
    end else if (tcp_fire) begin
      tcp_addr = tcp_data.entry;
    end
  end

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      scan_en[d] = 1'b0;
      scan_we[d] = 1'b0;
      if (fill_write) begin
        scan_en[d] = 1'b1;
        scan_we[d] = 1'b1;
      end else if (st_fire && sctx.st_dir == 1'(d)) begin
        scan_en[d] = 1'b1;
        scan_we[d] = 1'b1;
      end else if (fill_read) begin
        scan_en[d] = 1'b1;
      end else if (ld_fire && sctx.ld_dir == 1'(d)) begin
        scan_en[d] = 1'b1;
      end
    end
  end

  // A load is never taken beside a fill read, which reads at the head entry.
  always_comb begin
    for (int d = 0; d < 2; d++) begin
      scan_addr[d]  = head.entry;
      scan_wdata[d] = sctx.st_data;
      if (fill_bank) begin
        scan_addr[d]  = fill_q.entry;
        scan_wdata[d] = from_record ? fill_record.scan.dir[d] : fresh_scan;
      end else if (st_fire && sctx.st_dir == 1'(d)) begin
        scan_addr[d] = sctx.st_entry;
      end else if (ld_fire && sctx.ld_dir == 1'(d)) begin
        scan_addr[d] = sctx.ld_entry;
      end
    end
  end

  ndp_ram_sp #(
      .WIDTH(TCP_W),
      .DEPTH(CACHE_ENTRIES)
  ) u_tcp_ram (
      .clk  (clk),
      .en   (tcp_en),
      .we   (tcp_we),
      .addr (tcp_addr),
      .wdata(tcp_wdata),
      .rdata(tcp_rdata)
  );

  ndp_ram_sp #(
      .WIDTH($bits(flow_state_e)),
      .DEPTH(CACHE_ENTRIES)
  ) u_state_ram (
      .clk  (clk),
      .en   (state_en),
      .we   (state_we),
      .addr (tcp_addr),
      .wdata(state_wdata),
      .rdata(state_rdata)
  );

  for (genvar d = 0; d < 2; d++) begin : g_scan
    ndp_ram_sp #(
        .WIDTH(SCAN_DIR_W),
        .DEPTH(CACHE_ENTRIES)
    ) u_scan_ram (
        .clk  (clk),
        .en   (scan_en[d]),
        .we   (scan_we[d]),
        .addr (scan_addr[d]),
        .wdata(scan_wdata[d]),
        .rdata(scan_rdata[d])
    );
  end

  // SEQUENCE REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_write   <= 1'b0;
      result_valid <= 1'b0;
      ld_pending   <= 1'b0;
    end else begin
      fill_write   <= fill_read;
      result_valid <= out_issue;
      ld_pending   <= ld_fire;
    end
  end

  // The address and write data selects take a copy of fill_write without a
  // reset, so that synthesis keeps it apart from the one that the enables
  // and readies read. The copy follows fill_read from the second cycle of
  // reset on, and the enables keep the banks idle until then.
  always_ff @(posedge clk) begin
    fill_bank <= fill_read;
  end

  always_ff @(posedge clk) begin
    if (fill_read) begin
      fill_q   <= head;
      answer_q <= answer;
    end
    if (out_issue) begin
      result_q <= head;
    end
    ld_dir_q <= sctx.ld_dir;
  end

  // SCAN LOADS AND STORES
  assign sctx.ld_rsp_valid  = ld_pending;
  assign sctx.ld_rsp_data   = scan_rdata[ld_dir_q];
  assign st_dirty_en        = st_fire;
  assign st_dirty_entry     = sctx.st_entry;

  // VICTIM RECORD
  assign wb_rec_valid       = fill_write && fill_q.wb_en;
  assign wb_rec_slot        = fill_q.wb_slot;
  assign wb_rec_tcp         = tcp_rdata;
  assign wb_rec_scan.dir[0] = scan_rdata[0];
  assign wb_rec_scan.dir[1] = scan_rdata[1];
  assign wb_rec_ends        = answer_q;

  // FILL NOTICE
  assign fill_valid         = fill_write;

  always_comb begin
    fill       = '0;
    fill.entry = fill_q.entry;
    if (from_record) begin
      fill.ends = fill_ends(fill_record.tcp, fill_record.end_code,
                            (fill_q.kind == FILL_MERGE) ? merge_ends : rec_ends);
    end
  end

  // RESULT
  always_comb begin
    result_data          = '0;
    result_data.desc     = result_q.desc;
    result_data.status   = result_q.status;
    result_data.reason   = result_q.reason;
    result_data.entry    = result_q.entry;
    result_data.flow_id  = result_q.flow_id;
    result_data.sole_pin = result_q.sole_pin;
    result_data.cells    = result_q.cells;
    result_data.wr_count = result_q.wr_count;
    if (result_q.read_ctx) begin
      result_data.ctx   = tcp_rdata;
      result_data.state = flow_state_e'(state_rdata);
      if (tcp_fire && tcp_data.entry == result_q.entry) begin
        if (tcp_data.ctx_en) begin
          result_data.ctx = tcp_data.ctx;
        end
        if (tcp_data.state_en) begin
          result_data.state = tcp_data.state;
        end
      end
    end
  end

  // OUTPUT SLOTS
  assign out_valid = out_count != '0;
  assign out_data  = out_slot[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count <= '0;
    end else begin
      out_count <= out_count - 2'(out_pop) + 2'(result_valid);
    end
  end

  always_ff @(posedge clk) begin
    lookup_t slot[OUT_DEPTH];
    for (int s = 0; s < OUT_DEPTH; s++) begin
      slot[s] = out_slot[s];
    end
    if (out_pop) begin
      slot[0] = slot[1];
    end
    if (result_valid) begin
      slot[1'(out_count-2'(out_pop))] = result_data;
    end
    for (int s = 0; s < OUT_DEPTH; s++) begin
      out_slot[s] <= slot[s];
    end
  end

  assign idle = !head_valid && !fill_write && !result_valid && out_count == '0 &&
                !ends_req_valid && !answer_valid;

endmodule
