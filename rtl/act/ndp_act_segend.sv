// End of the last forwarded segment per cache entry and direction.
module ndp_act_segend
  import ndp_pkg::*;
#(
    parameter int DEPTH       = 2,
    parameter int QUERY_DEPTH = 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    fill_valid,
    input  fill_t                   fill,
    input  logic                    upd_valid,
    output logic                    upd_ready,
    input  logic      [ENTRY_W-1:0] upd_entry,
    input  logic                    upd_dir,
    input  logic      [       31:0] upd_end,
    input  logic                    upd_prior_valid,
    input  logic      [       31:0] upd_prior_nxt,    // N before the segment
    input  logic                    upd_advance,      // forwarded: move the end
    input  logic                    upd_fresh,        // new connection: clear both ends
    input  logic                    upd_read,         // reset request: report both ends
    output logic                    ends_valid,
    output logic      [        1:0] ends_flags,
    output logic      [       63:0] ends_seq,         // direction 1 on top
    input  logic                    query_valid,
    output logic                    query_ready,
    input  logic      [ENTRY_W-1:0] query_entry,
    input  logic                    query_open,       // open mark set: answer both ends cleared
    output logic                    query_rsp_valid,
    output ends_rsp_t               query_rsp
);

  localparam int QUERY_CNT_W = $clog2(QUERY_DEPTH + 1);
  localparam logic [QUERY_CNT_W-1:0] QUERY_FULL = QUERY_CNT_W'(QUERY_DEPTH);

  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic               dir;
    logic [31:0]        seg_end;
    logic               prior_valid;
    logic [31:0]        prior_nxt;
    logic               advance;
    logic               fresh;
    logic               read;
    logic               query;
  } upd_t;

  typedef ends_rsp_t word_t;

  upd_t                      upd_in;
  upd_t                      query_in;
  logic                      query_take;
  logic                      query_head_valid;
  logic  [      ENTRY_W-1:0] query_head;
  logic                      query_head_open;
  logic  [  QUERY_CNT_W-1:0] query_count;
  logic                      queue_valid;
  logic                      queue_ready;
  upd_t                      head;
  logic                      head_valid;
  logic                      head_take;

  logic                      stage_valid;
  logic                      stage_first;
  upd_t                      stage;
  word_t                     stage_old;
  word_t                     old_word;
  word_t                     new_word;
  word_t                     query_word;
  logic                      own_valid;
  logic                      own_load;
  logic                      own_behind;
  logic                      own_seg;
  logic                      own_same_load;
  logic                      own_same_seg;
  logic                      seg_changes;
  logic                      load_changes;
  logic                      stage_hit;
  logic                      stage_write;
  logic                      stage_done;

  logic                      stage_fwd_write;  // read missed the word now in the write register
  logic                      stage_fwd_last;  // read missed the word written in its own cycle

  logic                      write_we;
  logic  [      ENTRY_W-1:0] write_addr;
  word_t                     write_data;
  logic                      wr_we;
  logic  [      ENTRY_W-1:0] wr_addr;
  word_t                     wr_data;
  logic  [      ENTRY_W-1:0] fwd_addr;
  word_t                     fwd_data;
  logic  [$bits(word_t)-1:0] ram_rdata;
  word_t                     last_wdata;

  // UPDATE QUEUE
  // A query goes into the update queue ahead of a verdict's update, so it is
  // answered after every update queued before it. The verdict waits one cycle
  // for it, judged from registers.
  assign upd_in = '{
          entry: upd_entry,
          dir: upd_dir,
          seg_end: upd_end,
          prior_valid: upd_prior_valid,
          prior_nxt: upd_prior_nxt,
          advance: upd_advance,
          fresh: upd_fresh,
          read: upd_read,
          query: 1'b0
      };

  assign query_ready = (query_count != QUERY_FULL);
  assign query_take = query_valid && query_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  ndp_fifo #(
      .WIDTH(ENTRY_W + 1),
      .DEPTH(QUERY_DEPTH)
  ) u_queries (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (query_take),
      .in_ready (),
      .in_data  ({query_open, query_entry}),
      .out_valid(query_head_valid),
      .out_ready(queue_ready),
      .out_data ({query_head_open, query_head}),
      .count    (query_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    query_in       = '0;
    query_in.entry = query_head;
    query_in.fresh = query_head_open;
    query_in.query = 1'b1;
  end

  assign upd_ready   = queue_ready && !query_head_valid;
  assign queue_valid = query_head_valid || upd_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  ndp_fifo #(
      .WIDTH($bits(upd_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_valid),
      .in_ready (queue_ready),
      .in_data  (query_head_valid ? query_in : upd_in),
      .out_valid(head_valid),
      .out_ready(head_take),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // READ-MODIFY-WRITE
  // A fill owns the write port in its cycle and the update waits. A fill of
  // the update's own entry brings in a new occupant, so the update is dropped.
  // A query writes nothing and never waits.
  assign stage_hit   = fill_valid && (fill.entry == stage.entry);
  assign stage_write = stage_valid && !stage.query && !fill_valid;
  assign stage_done  = stage_valid && (stage.query || !fill_valid || stage_hit);
  assign head_take   = head_valid && (!stage_valid || stage_done);

  // Writes reach the RAM a cycle after the merge, so the word read in the
  // previous cycle misses both the write made in that cycle and the one still
  // in the write register. The two address compares are made when the read is
  // issued, so that only registered selects reach the merge.
  always_comb begin
    if (!stage_first) begin
      old_word = stage_old;
    end else if (stage_fwd_write) begin
      old_word = fwd_data;
    end else if (stage_fwd_last) begin
      old_word = last_wdata;
    end else begin
      old_word = word_t'(ram_rdata);
    end
  end

  // An end that is not valid takes the N the segment found, when ndp_tcp knew
  // it, whatever the verdict. A segment dropped after a pickup then leaves the
  // end where the receiver still expects it. The compares are made in
  // parallel to keep the load off the compare path.
  always_comb begin
    own_valid = old_word.ends.valid[stage.dir] && !stage.fresh;
    own_load = !own_valid && stage.prior_valid;
    own_behind = own_load ? seq_lt(stage.prior_nxt, stage.seg_end) :
        seq_lt(old_word.ends.seq[stage.dir], stage.seg_end);
    own_seg = stage.advance && (!(own_valid || own_load) || own_behind);
    own_same_load = (old_word.ends.seq[stage.dir] == stage.prior_nxt);
    own_same_seg = (old_word.ends.seq[stage.dir] == stage.seg_end);

    new_word = old_word;
    if (stage.fresh) begin
      new_word.ends.valid = '0;
    end
    if (own_load) begin
      new_word.ends.valid[stage.dir] = 1'b1;
      new_word.ends.seq[stage.dir]   = stage.prior_nxt;
    end
    if (own_seg) begin
      new_word.ends.valid[stage.dir] = 1'b1;
      new_word.ends.seq[stage.dir]   = stage.seg_end;
    end

    // changed since the fill
    // Both outcomes of the own end are judged ahead of the compare that
    // picks one, so the changed bit costs one select after it.
    seg_changes = !old_word.ends.valid[stage.dir] || !own_same_seg;
    if (own_load) begin
      load_changes = !old_word.ends.valid[stage.dir] || !own_same_load;
    end else begin
      load_changes = stage.fresh && old_word.ends.valid[stage.dir];
    end
    if ((stage.fresh && old_word.ends.valid[!stage.dir]) ||
        (own_seg ? seg_changes : load_changes)) begin
      new_word.changed = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_first <= 1'b0;
    end else begin
      stage_first <= head_take;
      if (head_take) begin
        stage_valid <= 1'b1;
      end else if (stage_done) begin
        stage_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_take) begin
      stage           <= head;
      stage_fwd_write <= write_we && (write_addr == head.entry);
      stage_fwd_last  <= wr_we && (fwd_addr == head.entry);
    end
    if (stage_valid) begin
      stage_old <= old_word;
    end
  end

  // READ RESULTS
  // A reset request reports the ends with its own load applied. A query
  // reports them as stored, or both cleared for an entry whose new
  // connection has had no verdict yet.
  always_comb begin
    query_word = old_word;
    if (stage.fresh) begin
      query_word.ends.valid = '0;
      query_word.changed    = old_word.changed || (|old_word.ends.valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ends_valid      <= 1'b0;
      query_rsp_valid <= 1'b0;
    end else begin
      ends_valid      <= stage_done && stage.read;
      query_rsp_valid <= stage_valid && stage.query;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_done && stage.read) begin
      ends_flags <= new_word.ends.valid;
      ends_seq   <= new_word.ends.seq;
    end
    if (stage_valid && stage.query) begin
      query_rsp <= query_word;
    end
  end

  // STORE
  // The merged word is registered before the RAM, whose write data fans out
  // to every macro of the array. The forward path reads its own copy, which
  // loads only on a write, so that synthesis keeps the two registers apart.
  assign write_we   = fill_valid || stage_write;
  assign write_addr = fill_valid ? fill.entry : stage.entry;
  assign write_data = fill_valid ? '{changed: 1'b0, ends: fill.ends} : new_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_we <= 1'b0;
    end else begin
      wr_we <= write_we;
    end
  end

  always_ff @(posedge clk) begin
    wr_addr    <= write_addr;
    wr_data    <= write_data;
    last_wdata <= fwd_data;
    if (write_we) begin
      fwd_addr <= write_addr;
      fwd_data <= write_data;
    end
  end

  ndp_ram_1r1w #(
      .WIDTH($bits(word_t)),
      .DEPTH(CACHE_ENTRIES)
  ) u_ram (
      .clk  (clk),
      .we   (wr_we),
      .waddr(wr_addr),
      .wdata(wr_data),
      .re   (head_take),
      .raddr(head.entry),
      .rdata(ram_rdata)
  );

endmodule
