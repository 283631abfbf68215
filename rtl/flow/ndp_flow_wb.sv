// Write-back buffer, table clear and the DRAM write side.
module ndp_flow_wb
  import ndp_pkg::*;
  import ndp_flow_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // SLOT ALLOCATION
    input  logic      alloc_en,
    input  wb_alloc_t alloc,
    output wb_view_t  view,

    // MERGES
    input  logic                hold_en,      // a miss takes a slot's record
    input  logic [    WB_W-1:0] hold_slot,
    input  logic                merge_re,     // the record store reads it
    input  logic [    WB_W-1:0] merge_slot,
    output logic                merge_ready,
    output logic [RECORD_W-1:0] merge_rdata,
    output logic [1:0][31:0]    merge_ends,

    // BUCKET READS IN FLIGHT
    input logic [MSHRS-1:0]               mshr_reading,
    input logic [MSHRS-1:0][BUCKET_W-1:0] mshr_bucket,

    // VICTIM RECORDS
    input logic                 rec_valid,
    input logic      [WB_W-1:0] rec_slot,
    input tcp_ctx_t             rec_tcp,
    input scan_ctx_t            rec_scan,
    input ends_rsp_t            rec_ends,

    // TABLE CLEAR
    input  logic clear_start,
    input  logic unit_idle,
    output logic clear_busy,
    output logic clear_inval,
    output logic clear_done,

    // DRAM WRITES
    output logic                  awvalid,
    input  logic                  awready,
    output logic [  AXI_ID_W-1:0] awid,
    output logic [AXI_ADDR_W-1:0] awaddr,
    output logic [           7:0] awlen,
    output logic [           2:0] awsize,
    output logic [           1:0] awburst,
    output logic                  wvalid,
    input  logic                  wready,
    output logic [    DATA_W-1:0] wdata,
    output logic [    KEEP_W-1:0] wstrb,
    output logic                  wlast,
    input  logic                  bvalid,
    input  logic [  AXI_ID_W-1:0] bid,
    input  logic                  berror,      // SLVERR or DECERR
    output logic                  bready,
    output logic                  write_error
);

  // Only the table bases and the bucket count are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t unused_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_cfg = cfg;

  localparam int CLEAR_OUTSTANDING = 16;
  localparam int CLEAR_CNT_W = BUCKET_W + 1;

  typedef enum logic [2:0] {
    W_FREE,
    W_WAIT_RECORD,
    W_SEND,
    W_WAIT_B,
    W_HELD          // written, record still wanted by a merge
  } slot_state_e;

  typedef enum logic [2:0] {
    E_IDLE,
    E_RECORD0,      // record address and first beat
    E_RECORD1,      // end table or tag address and second record beat
    E_ENDS,         // tag address and end table beat
    E_TAG,          // tag beat, with its address for a retire slot
    E_CLEAR0,
    E_CLEAR1
  } engine_state_e;

  slot_state_e                     slot_state_q   [WB_SLOTS];
  logic          [            1:0] slot_bcount_q  [WB_SLOTS];
  logic          [   BUCKET_W-1:0] slot_bucket_q  [WB_SLOTS];
  logic          [            1:0] slot_dway_q    [WB_SLOTS];
  bucket_tag_t                     slot_tag_q     [WB_SLOTS];
  logic          [   WB_SLOTS-1:0] slot_retire_q;
  logic          [   WB_SLOTS-1:0] slot_mark_q;
  logic          [   WB_SLOTS-1:0] slot_dirty_q;
  logic          [   WB_SLOTS-1:0] slot_table_q;   // writes an end table beat
  logic          [ REST_KEY_W-1:0] slot_rest_q    [WB_SLOTS];

  engine_state_e                   engine_q;
  engine_state_e                   engine_next;
  logic                            aw_done_q;     // no address handshake left in this state
  logic                            w_done_q;      // no data handshake left in this state
  logic                            step;
  logic                            engine_free;
  logic          [       WB_W-1:0] engine_slot_q;
  logic          [   WB_SLOTS-1:0] send_req;
  logic          [   WB_SLOTS-1:0] read_open;
  logic                            send_any;
  logic          [       WB_W-1:0] send_slot;
  logic                            start_send;
  record_t                         rec_wdata;
  logic          [RECORD_W+63:0]   rec_rdata;      // record and the ends of the table beat
  logic                            rec_write;
  logic                            rec_held;
  logic          [            2:0] engine_lane;
  logic                            aw_ends;        // the address offered is of the end table

  logic                            clear_active_q;
  logic          [CLEAR_CNT_W-1:0] clear_index_q;
  logic          [CLEAR_CNT_W-1:0] clear_total;
  logic          [            4:0] clear_out_q;
  logic                            clear_b;
  logic                            start_clear;
  logic                            slot_b;
  logic          [       WB_W-1:0] b_slot;
  logic                            aw_fire;
  logic                            aw_load;
  logic          [   WB_SLOTS-1:0] send_first;
  logic          [AXI_ADDR_W-1:0] first_addr     [WB_SLOTS];  // record's, or tag's of a retire slot
  logic          [     BUCKET_W:0] engine_row;  // bucket and beat of the data way
  logic          [AXI_ADDR_W-1:0] engine_tag_addr;
  logic          [AXI_ADDR_W-1:0] engine_end_addr;
  logic          [AXI_ADDR_W-1:0] clear_addr;
  logic          [AXI_ADDR_W-1:0] aw_next;
  logic          [AXI_ADDR_W-1:0] awaddr_q;
  logic          [   WB_SLOTS-1:0] hold_q;
  logic                            free_valid;
  logic          [       WB_W-1:0] free_slot;
  logic                            free_evt;
  logic                            b_done;
  logic                            b_held;
  logic                            merge_done;
  logic                            w_fire;

  // A tag write waits for any read of its bucket still in flight.
  always_comb begin
    for (int s = 0; s < WB_SLOTS; s++) begin
      read_open[s] = 1'b0;
      for (int m = 0; m < MSHRS; m++) begin
        if (mshr_reading[m] && mshr_bucket[m] == slot_bucket_q[s]) begin
          read_open[s] = 1'b1;
        end
      end
    end
  end

  // SLOT VIEW
  always_comb begin
    free_valid = 1'b0;
    free_slot  = '0;
    send_any   = 1'b0;
    send_slot  = '0;
    for (int s = WB_SLOTS - 1; s >= 0; s--) begin
      send_req[s] = slot_state_q[s] == W_SEND && !read_open[s];
      if (slot_state_q[s] == W_FREE) begin
        free_valid = 1'b1;
        free_slot  = WB_W'(s);
      end
      if (send_req[s]) begin
        send_any  = 1'b1;
        send_slot = WB_W'(s);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < WB_SLOTS; s++) begin
      view.pending[s]  = slot_state_q[s] inside {W_WAIT_RECORD, W_SEND, W_WAIT_B};
      view.bucket[s]   = slot_bucket_q[s];
      view.dway[s]     = slot_dway_q[s];
      view.tag[s]      = slot_tag_q[s];
      view.retire[s]   = slot_retire_q[s];
      view.key_rest[s] = slot_rest_q[s];
    end
  end

  assign view.free_valid = free_valid;
  assign view.free_slot  = free_slot;
  assign view.free_evt   = free_evt;

  // RECORD DATA
  // A victim that is clean and whose ends are unchanged since its fill is
  // not written, and its slot frees as its record arrives.
  always_comb begin
    rec_wdata          = '0;
    rec_wdata.tcp      = rec_tcp;
    rec_wdata.scan     = rec_scan;
    rec_wdata.key_rest = slot_rest_q[rec_slot];
    rec_wdata.end_code = end_codes(rec_tcp, rec_ends.ends);
  end

  assign rec_write = slot_dirty_q[rec_slot] || rec_ends.changed;
  assign rec_held  = hold_q[rec_slot] || (hold_en && hold_slot == rec_slot);

  ndp_ram_1r1w #(
      .WIDTH(RECORD_W + 64),
      .DEPTH(WB_SLOTS)
  ) u_record_ram (
      .clk  (clk),
      .we   (rec_valid),
      .waddr(rec_slot),
      .wdata({rec_ends.ends.seq, rec_wdata}),
      .re   (start_send || merge_re),
      .raddr(merge_re ? merge_slot : send_slot),
      .rdata(rec_rdata)
  );

  // A merge read waits while the engine still sends from the read port, and
  // a send waits for a merge read of the same cycle.
  assign merge_ready = !(engine_q inside {E_RECORD0, E_RECORD1, E_ENDS});
  assign merge_rdata = rec_rdata[RECORD_W-1:0];
  assign merge_ends  = rec_rdata[RECORD_W+:64];

  // RESPONSES
  always_ff @(posedge clk) begin
    bready <= rst_n;
  end

  assign clear_b = bvalid && bready && bid == CLEAR_ID;
  assign slot_b = bvalid && bready && bid != CLEAR_ID;
  assign b_slot = bid[WB_W-1:0];
  assign write_error = bvalid && bready && berror;

  // A slot whose record a merge still wants is kept past its last B. The
  // last B still counts as a free event, because it unblocks a victim whose
  // earlier copy was in this slot.
  // A retire slot writes its tag alone.
  assign b_done = slot_b && slot_bcount_q[b_slot] ==
                  (slot_retire_q[b_slot] ? 2'd0 : (slot_table_q[b_slot] ? 2'd2 : 2'd1));
  assign b_held      = (hold_q[b_slot] && !(merge_re && merge_slot == b_slot)) ||
                       (hold_en && hold_slot == b_slot);
  assign merge_done = merge_re && slot_state_q[merge_slot] == W_HELD;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_evt <= 1'b0;
    end else begin
      free_evt <= b_done || merge_done || (rec_valid && !rec_write);
    end
  end

  // SLOTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < WB_SLOTS; s++) begin
        slot_state_q[s]  <= W_FREE;
        slot_bcount_q[s] <= '0;
      end
      hold_q <= '0;
    end else begin
      if (hold_en) begin
        hold_q[hold_slot] <= 1'b1;
      end
      if (merge_re) begin
        hold_q[merge_slot] <= 1'b0;
      end
      if (merge_done) begin
        slot_state_q[merge_slot] <= W_FREE;
      end
      if (alloc_en) begin
        slot_state_q[free_slot]  <= W_WAIT_RECORD;
        slot_bcount_q[free_slot]  <= '0;
        slot_bucket_q[free_slot] <= alloc.bucket;
        slot_dway_q[free_slot]   <= alloc.dway;
        slot_tag_q[free_slot]    <= alloc.tag;
        slot_retire_q[free_slot] <= alloc.retire;
        slot_mark_q[free_slot]   <= alloc.mark;
        slot_dirty_q[free_slot]  <= alloc.dirty;
        slot_table_q[free_slot]  <= 1'b0;
        if (alloc.retire) begin
          slot_state_q[free_slot] <= W_SEND;
        end
        slot_rest_q[free_slot] <= alloc.key_rest;
      end
      if (rec_valid) begin
        slot_table_q[rec_slot] <= rec_write && table_end(rec_wdata.end_code);
        if (rec_write) begin
          slot_state_q[rec_slot] <= W_SEND;
        end else begin
          slot_state_q[rec_slot] <= rec_held ? W_HELD : W_FREE;
        end
      end
      if (start_send) begin
        slot_state_q[send_slot] <= W_WAIT_B;
      end
      if (slot_b) begin
        if (b_done) begin
          slot_state_q[b_slot] <= b_held ? W_HELD : W_FREE;
        end
        slot_bcount_q[b_slot] <= slot_bcount_q[b_slot] + 2'd1;
      end
    end
  end

  // WRITE ENGINE
  // The address and data channels move together. A record's address goes
  // with its first beat, the next address (the end table's, else the tag's)
  // with its second and the tag's with the end table beat, so an eviction
  // takes as many cycles as the beats it writes. Each state waits for both
  // of its handshakes, which may come in different cycles, and a beat may be
  // taken ahead of its address as AXI allows. The next slot starts in the
  // cycle the last beat is taken.
  assign clear_total = CLEAR_CNT_W'(1) << cfg.bucket_log2;
  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign step = engine_q != E_IDLE && (aw_done_q || aw_fire) && (w_done_q || w_fire);
  assign engine_free = engine_q == E_IDLE || (step && engine_q inside {E_TAG, E_CLEAR1});
  assign start_send = engine_free && send_any && !merge_re;
  // The first bucket waits until every slot's write is answered, because a
  // write on a slot's ID could otherwise land after the clear's own.
  assign start_clear = engine_free && !send_any && clear_active_q && unit_idle &&
                       (clear_index_q != '0 || !(|view.pending)) &&
                       clear_index_q != clear_total &&
                       clear_out_q != 5'(CLEAR_OUTSTANDING);

  always_comb begin
    engine_next = engine_q;
    if (start_send && slot_retire_q[send_slot]) begin
      engine_next = E_TAG;
    end else if (start_send) begin
      engine_next = E_RECORD0;
    end else if (start_clear) begin
      engine_next = E_CLEAR0;
    end else if (engine_free) begin
      engine_next = E_IDLE;
    end else if (step) begin
      case (engine_q)
        E_RECORD0: engine_next = E_RECORD1;
        E_RECORD1: engine_next = slot_table_q[engine_slot_q] ? E_ENDS : E_TAG;
        E_ENDS:    engine_next = E_TAG;
        E_CLEAR0:  engine_next = E_CLEAR1;
        default:   engine_next = E_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_q  <= E_IDLE;
      aw_done_q <= 1'b1;
      w_done_q  <= 1'b1;
    end else begin
      engine_q <= engine_next;
      if (step || engine_free) begin
        // the tag beat of a record and the second clear beat carry no address
        aw_done_q <= engine_next == E_IDLE || engine_next == E_CLEAR1 ||
                     (engine_next == E_TAG && engine_q inside {E_RECORD1, E_ENDS});
        w_done_q  <= engine_next == E_IDLE;
      end else begin
        aw_done_q <= aw_done_q || aw_fire;
        w_done_q  <= w_done_q || w_fire;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_send) begin
      engine_slot_q <= send_slot;
    end
  end

  // WRITE ADDRESS
  // The address is held in a register, so the arbiter's address slice is fed
  // from a flop. It is loaded whenever the engine can start, with that of the
  // slot to send or else of the next bucket to clear, and as each address of
  // a record's slot is taken, with the next one.
  assign aw_load = engine_free || (engine_q == E_RECORD0 && aw_fire) ||
                   (engine_q == E_RECORD1 && aw_fire && slot_table_q[engine_slot_q]);

  // The first address of every slot is summed ahead of the send pick, which
  // then only selects it. The later addresses of a record's slot are those of
  // the engine's slot.
  always_comb begin
    for (int s = 0; s < WB_SLOTS; s++) begin
      if (slot_retire_q[s]) begin
        first_addr[s] = cfg.bucket_base +
                        (AXI_ADDR_W'({slot_bucket_q[s], slot_dway_q[s][1]}) << 6);
      end else begin
        first_addr[s] = cfg.record_base +
                        (AXI_ADDR_W'({slot_bucket_q[s], slot_dway_q[s]}) << 7);
      end
    end
  end

  assign engine_row      = {slot_bucket_q[engine_slot_q], slot_dway_q[engine_slot_q][1]};
  assign engine_tag_addr = cfg.bucket_base + (AXI_ADDR_W'(engine_row) << 6);
  assign engine_end_addr = {cfg.end_base[AXI_ADDR_W-1:6], 6'd0} +
                           (AXI_ADDR_W'(engine_row[BUCKET_W:2]) << 6);
  assign clear_addr      = cfg.bucket_base + (AXI_ADDR_W'(clear_index_q) << 7);

  always_comb begin
    send_first = send_req & (~send_req + WB_SLOTS'(1));
    aw_next    = '0;
    if (engine_q == E_RECORD0 && slot_table_q[engine_slot_q]) begin
      aw_next = engine_end_addr;
    end else if (engine_q inside {E_RECORD0, E_RECORD1}) begin
      aw_next = engine_tag_addr;
    end else if (send_any) begin
      for (int s = 0; s < WB_SLOTS; s++) begin
        if (send_first[s]) begin
          aw_next |= first_addr[s];
        end
      end
    end else begin
      aw_next = clear_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      awaddr_q <= aw_next;
    end
  end

  assign awaddr = awaddr_q;

  // CHANNEL OUTPUTS
  assign engine_lane = {slot_bucket_q[engine_slot_q][0], slot_dway_q[engine_slot_q]};
  assign aw_ends     = engine_q == E_RECORD1 && slot_table_q[engine_slot_q];

  always_comb begin
    awvalid = engine_q != E_IDLE && !aw_done_q;
    awid    = {1'b0, (AXI_ID_W - 1)'(engine_slot_q)};
    awlen   = 8'd0;
    wvalid  = engine_q != E_IDLE && !w_done_q;
    wdata   = rec_rdata[DATA_W-1:0];
    wstrb   = '1;
    wlast   = 1'b0;
    case (engine_q)
      E_RECORD0: begin
        awlen = 8'd1;
      end
      E_RECORD1: begin
        wdata = rec_rdata[RECORD_W-1:DATA_W];
        wlast = 1'b1;
      end
      // The flow's 8 bytes go to every lane, and the strobes pick its own.
      E_ENDS: begin
        wdata = {(DATA_W / 64) {rec_rdata[RECORD_W+:64]}};
        wstrb = KEEP_W'(8'hFF) << {engine_lane, 3'd0};
        wlast = 1'b1;
      end
      E_TAG: begin
        wlast = 1'b1;
        if (slot_dway_q[engine_slot_q][0]) begin
          wdata = {slot_tag_q[engine_slot_q], {TAG_W{1'b0}}};
          wstrb = {{(KEEP_W / 2) {1'b1}}, {(KEEP_W / 2) {1'b0}}};
        end else begin
          wdata = {{TAG_W{1'b0}}, slot_tag_q[engine_slot_q]};
          wstrb = {{(KEEP_W / 2) {1'b0}}, {(KEEP_W / 2) {1'b1}}};
        end
        // An age mark writes the tag's first byte alone, because the slot
        // holds no key.
        if (slot_mark_q[engine_slot_q]) begin
          wstrb = KEEP_W'(1) << (slot_dway_q[engine_slot_q][0] ? KEEP_W / 2 : 0);
        end
      end
      E_CLEAR0: begin
        awid  = CLEAR_ID;
        awlen = 8'd1;
        wdata = '0;
      end
      E_CLEAR1: begin
        wdata = '0;
        wlast = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign awsize = 3'd6;
  assign awburst = 2'b01;

  // TABLE CLEAR
  assign clear_inval = clear_start && !clear_active_q;
  assign clear_busy = clear_active_q;
  assign clear_done = clear_active_q && clear_index_q == clear_total && clear_out_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_active_q <= 1'b0;
      clear_index_q  <= '0;
      clear_out_q    <= '0;
    end else begin
      if (clear_inval) begin
        clear_active_q <= 1'b1;
        clear_index_q  <= '0;
      end else if (clear_done) begin
        clear_active_q <= 1'b0;
      end
      if (engine_q == E_CLEAR0 && aw_fire) begin
        clear_index_q <= clear_index_q + CLEAR_CNT_W'(1);
      end
      clear_out_q <= clear_out_q + 5'(engine_q == E_CLEAR0 && aw_fire) - 5'(clear_b);
    end
  end

endmodule
