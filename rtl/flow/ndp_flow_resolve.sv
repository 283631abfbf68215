// Bucket resolution of the MSHRs: tag match and way allocation, pipelined.
module ndp_flow_resolve
  import ndp_pkg::*;
  import ndp_flow_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input midstream_policy_e              midstream,
    input logic              [TIME_W-1:0] now,
    input timeouts_t                      timeouts,

    // ONE RESOLUTION A CYCLE
    input logic              start,
    input logic [ MSHRS-1:0] start_grant,  // one-hot form of the index
    input logic [MSHR_W-1:0] start_idx,

    // BUCKET COPIES AND KEYS
    input logic                 copy_we,
    input logic                 copy_beat,
    input logic [   MSHR_W-1:0] copy_idx,
    input logic [   DATA_W-1:0] copy_wdata,
    input logic                 key_we,
    input logic [   MSHR_W-1:0] key_waddr,
    input logic [TAG_KEY_W-1:0] key_wdata,

    // STATE OF THE MSHR BEING DECIDED
    input logic [WAYS-1:0] done_cached,
    input logic [WAYS-1:0] done_tried,
    input logic            done_syn,

    // RESULT
    output logic                     done_valid,
    output logic        [MSHR_W-1:0] done_idx,
    output logic                     found,
    output logic                     alloc,
    output logic                     full,
    output logic                     pickup,
    output logic        [       1:0] way,
    output flow_state_e              way_state,
    output logic        [TIME_W-1:0] way_last,
    output logic                     way_mark,
    output logic        [  WAYS-1:0] aged,        // live ways in DRAM alone, idle too long
    output logic        [  WAYS-1:0] live,        // live ways in DRAM alone
    output logic        [  WAYS-1:0][7:0] low     // byte 0 of each tag
);

  logic                        compare_valid;
  logic        [    MSHRS-1:0] compare_sel;
  logic        [   MSHR_W-1:0] compare_idx;
  logic        [   DATA_W-1:0] copy0_rdata;
  logic        [   DATA_W-1:0] copy1_rdata;
  logic        [TAG_KEY_W-1:0] key_rdata;
  bucket_tag_t [     WAYS-1:0] compare_tag;
  logic        [     WAYS-1:0] compare_match;
  bucket_tag_t [     WAYS-1:0] done_tag;
  logic        [     WAYS-1:0] done_match;
  logic        [     WAYS-1:0] avail;
  logic        [     WAYS-1:0] cands;
  logic        [     WAYS-1:0] free_ways;
  logic        [     WAYS-1:0] syn_ways;
  logic        [          2:0] syn_count;
  logic        [          1:0] oldest;

  // older in modulo time
  function automatic logic older(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  // COPIES
  ndp_ram_1r1w #(
      .WIDTH(TAG_KEY_W),
      .DEPTH(MSHRS)
  ) u_key_ram (
      .clk  (clk),
      .we   (key_we),
      .waddr(key_waddr),
      .wdata(key_wdata),
      .re   (start),
      .raddr(start_idx),
      .rdata(key_rdata)
  );

  ndp_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(MSHRS)
  ) u_copy0_ram (
      .clk  (clk),
      .we   (copy_we && !copy_beat),
      .waddr(copy_idx),
      .wdata(copy_wdata),
      .re   (start),
      .raddr(start_idx),
      .rdata(copy0_rdata)
  );

  ndp_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(MSHRS)
  ) u_copy1_ram (
      .clk  (clk),
      .we   (copy_we && copy_beat),
      .waddr(copy_idx),
      .wdata(copy_wdata),
      .re   (start),
      .raddr(start_idx),
      .rdata(copy1_rdata)
  );

  // STAGE 1: TAG COMPARE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_valid <= 1'b0;
      done_valid    <= 1'b0;
    end else begin
      compare_valid <= start;
      done_valid    <= compare_valid;
    end
  end

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      compare_tag[w] = (w < 2) ? copy0_rdata[TAG_W*(w%2)+:TAG_W] : copy1_rdata[TAG_W*(w%2)+:TAG_W];
      compare_match[w] = compare_tag[w].state != FS_FREE && compare_tag[w].key == key_rdata;
    end
  end

  // The grant is registered one-hot and encoded after the register.
  assign compare_idx = MSHR_W'(onehot_index(64'(compare_sel)));

  always_ff @(posedge clk) begin
    compare_sel <= start_grant;
    done_idx    <= compare_idx;
    done_tag    <= compare_tag;
    done_match  <= compare_match;
  end

  // STAGE 2: DECIDE
  // Cached ways are never taken over, because the on-chip copy is newer than
  // the bucket. SYN-only ways count towards the limit of two only while
  // they are held in DRAM alone.
  always_comb begin
    avail     = ~done_cached;
    cands     = done_match & avail & ~done_tried;
    syn_count = '0;
    for (int w = 0; w < WAYS; w++) begin
      free_ways[w] = avail[w] && done_tag[w].state == FS_FREE;
      syn_ways[w]  = avail[w] && done_tag[w].state == FS_SYN_ONLY;
      syn_count    = syn_count + 3'(syn_ways[w]);
    end
    oldest = first_way(syn_ways);
    for (int w = 0; w < WAYS; w++) begin
      logic is_oldest;
      is_oldest = syn_ways[w];
      for (int v = 0; v < WAYS; v++) begin
        if (v != w && syn_ways[v] && older(done_tag[v].last_seen, done_tag[w].last_seen)) begin
          is_oldest = 1'b0;
        end
      end
      if (is_oldest) begin
        oldest = 2'(w);
      end
    end
    pickup = !done_syn && midstream == MS_PICKUP;
    found  = |cands;
    alloc  = 1'b0;
    full   = 1'b0;
    way    = first_way(cands);
    if (!found && (done_syn || pickup)) begin
      if (done_syn && syn_count >= 3'd2) begin
        alloc = 1'b1;
        way   = oldest;
      end else if (|free_ways) begin
        alloc = 1'b1;
        way   = first_way(free_ways);
      end else if (|syn_ways) begin
        alloc = 1'b1;
        way   = oldest;
      end else begin
        full = 1'b1;
      end
    end
    for (int w = 0; w < WAYS; w++) begin
      live[w] = avail[w] && done_tag[w].state != FS_FREE;
      aged[w] = live[w] && way_aged(done_tag[w].state, done_tag[w].last_seen, now, timeouts);
      low[w]  = done_tag[w][7:0];
    end
    way_state = done_tag[way].state;
    way_last  = done_tag[way].last_seen;
    way_mark  = done_tag[way].rsvd;
  end

endmodule
