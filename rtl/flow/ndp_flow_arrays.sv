// Tag and state arrays of the context cache with write bypass, valid and dirty bits.
module ndp_flow_arrays
  import ndp_pkg::*;
  import ndp_flow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // READ, ONE CYCLE AHEAD OF THE COMPARE
    input  logic                  tag_re,
    input  logic                  meta_re,
    input  logic      [SET_W-1:0] raddr,
    input  logic      [SET_W-1:0] compare_set,
    output set_tag_t              tag,
    output set_tag_t              tag_older,    // before this cycle's write
    output logic                  tag_written,  // this cycle's write is to the compare set
    output set_meta_t             meta,
    output logic      [ WAYS-1:0] valid,
    output logic      [ WAYS-1:0] dirty,

    // WRITE FROM THE DECIDE STAGE
    input logic                  tag_we,
    input logic                  meta_we,
    input logic      [SET_W-1:0] waddr,
    input set_tag_t              tag_wdata,
    input set_meta_t             meta_wdata,

    // VALID AND DIRTY UPDATES
    input logic               fill_en,
    input logic [  SET_W-1:0] fill_set,
    input logic [        1:0] fill_way,
    input logic               fill_dirty,
    input logic               retire_en,
    input logic [  SET_W-1:0] retire_set,
    input logic [        1:0] retire_way,
    input logic               mark_a_en,
    input logic [ENTRY_W-1:0] mark_a_entry,
    input logic               mark_b_en,
    input logic [ENTRY_W-1:0] mark_b_entry,
    input logic               clear
);

  localparam int GROUP_W = 5;   // low set bits that the compare stage selects by
  localparam int GROUP = 1 << GROUP_W;

  logic      [ WAYS-1:0] valid_q         [CACHE_SETS];
  logic      [ WAYS-1:0] dirty_q         [CACHE_SETS];
  set_bits_t             read_group_q    [GROUP];  // sets sharing the compare set's upper bits
  set_bits_t             read_bits;
  set_bits_t             settled_bits;
  set_bits_t             seen_bits;
  bits_update_t          update;
  bits_update_t          update_q;         // written to the bits in this cycle
  bits_update_t          update_qq;        // written in the last cycle, after the read ahead
  set_tag_t              tag_rdata;
  set_meta_t             meta_rdata;
  logic                  tag_we_prev;
  set_tag_t              tag_wdata_prev;
  logic                  meta_we_prev;
  set_meta_t             meta_wdata_prev;
  logic                  same_set_q;       // the compare set is written in this cycle
  logic                  prev_set_q;       // the compare set was written in the last cycle

  // RAMS
  ndp_ram_1r1w #(
      .WIDTH($bits(set_tag_t)),
      .DEPTH(CACHE_SETS)
  ) u_tag_ram (
      .clk  (clk),
      .we   (tag_we),
      .waddr(waddr),
      .wdata(tag_wdata),
      .re   (tag_re),
      .raddr(raddr),
      .rdata(tag_rdata)
  );

  ndp_ram_1r1w #(
      .WIDTH($bits(set_meta_t)),
      .DEPTH(CACHE_SETS)
  ) u_meta_ram (
      .clk  (clk),
      .we   (meta_we),
      .waddr(waddr),
      .wdata(meta_wdata),
      .re   (meta_re),
      .raddr(raddr),
      .rdata(meta_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_we_prev  <= 1'b0;
      meta_we_prev <= 1'b0;
    end else begin
      tag_we_prev  <= tag_we;
      meta_we_prev <= meta_we;
    end
  end

  always_ff @(posedge clk) begin
    tag_wdata_prev  <= tag_wdata;
    meta_wdata_prev <= meta_wdata;
  end

  // BYPASS
  // The arrays return the word as it was two writes ago, so the write of this
  // cycle and of the previous cycle are merged here. The set compares are made
  // a cycle ahead against the set being read, which the set pipeline passes
  // on as the next compare set, as it passes the compare set on as the next
  // write address.
  always_ff @(posedge clk) begin
    same_set_q <= compare_set == raddr;
    prev_set_q <= waddr == raddr;
  end

  always_comb begin
    tag_older = tag_rdata;
    if (tag_we_prev && prev_set_q) begin
      tag_older = tag_wdata_prev;
    end
    meta = meta_rdata;
    if (meta_we_prev && prev_set_q) begin
      meta = meta_wdata_prev;
    end
    if (meta_we && same_set_q) begin
      meta = meta_wdata;
    end
  end

  assign tag_written = tag_we && same_set_q;
  assign tag         = tag_written ? tag_wdata : tag_older;

  // VALID AND DIRTY BITS
  // The words are read with the RAMs, a cycle ahead of the compare, and the
  // updates are written a cycle late. Both keep the wide select and the write
  // decode of every set off the decide stage's loop through the victim choice
  // and the fill. The read ahead takes the group of sets that share the upper
  // bits of the set being read, so that the late read address selects over
  // fewer levels, and the compare stage picks its set from the group. It then
  // applies the updates that the read has not seen, and those of this cycle.
  assign update = '{
      fill_en: fill_en,
      fill_set: fill_set,
      fill_way: fill_way,
      fill_dirty: fill_dirty,
      retire_en: retire_en,
      retire_set: retire_set,
      retire_way: retire_way,
      mark_a_en: mark_a_en,
      mark_a_entry: mark_a_entry,
      mark_b_en: mark_b_en,
      mark_b_entry: mark_b_entry,
      clear: clear
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_q  <= '0;
      update_qq <= '0;
    end else begin
      update_q  <= update;
      update_qq <= update_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUP; g++) begin
      read_group_q[g].valid <= valid_q[{raddr[SET_W-1:GROUP_W], GROUP_W'(g)}];
      read_group_q[g].dirty <= dirty_q[{raddr[SET_W-1:GROUP_W], GROUP_W'(g)}];
    end
  end

  assign read_bits = read_group_q[compare_set[GROUP_W-1:0]];

  // bits as they will be after this cycle's updates
  always_comb begin
    settled_bits = bits_stored(bits_stored(read_bits, compare_set, update_qq), compare_set,
                               update_q);
    seen_bits    = bits_seen(settled_bits, compare_set, update);
    valid        = seen_bits.valid;
    dirty        = seen_bits.dirty;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || update_q.clear) begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        valid_q[s] <= '0;
        dirty_q[s] <= '0;
      end
    end else begin
      if (update_q.mark_a_en) begin
        dirty_q[update_q.mark_a_entry[ENTRY_W-1:2]][update_q.mark_a_entry[1:0]] <= 1'b1;
      end
      if (update_q.mark_b_en) begin
        dirty_q[update_q.mark_b_entry[ENTRY_W-1:2]][update_q.mark_b_entry[1:0]] <= 1'b1;
      end
      if (update_q.retire_en) begin
        valid_q[update_q.retire_set][update_q.retire_way] <= 1'b0;
        dirty_q[update_q.retire_set][update_q.retire_way] <= 1'b0;
      end
      if (update_q.fill_en) begin
        valid_q[update_q.fill_set][update_q.fill_way] <= 1'b1;
        dirty_q[update_q.fill_set][update_q.fill_way] <= update_q.fill_dirty;
      end
    end
  end

endmodule
