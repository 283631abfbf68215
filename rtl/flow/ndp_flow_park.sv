// Parked miss descriptors, their links and the overflow list.
module ndp_flow_park
  import ndp_pkg::*;
  import ndp_flow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The store takes only the list and slot fields of the outcomes.
    /* verilator lint_off UNUSEDSIGNAL */
    input tags_out_t from_tags,
    /* verilator lint_on UNUSEDSIGNAL */

    // LISTS OF THE MSHR FILE
    input  logic              walk_join,         // a new lookup joins a list that is not empty
    input  logic [PARK_W-1:0] walk_join_tail,
    input  logic              walk_repark,       // a replay returns to a list that is not empty
    input  logic [PARK_W-1:0] walk_repark_tail,
    input  logic [PARK_W-1:0] walk_head,         // head of the granted MSHR walk
    output logic [PARK_W-1:0] walk_next,
    input  logic              mshr_free,
    input  logic              mshr_busy,         // an MSHR walks or installs

    // STORE
    output logic               free_valid,
    output logic  [PARK_W-1:0] free_slot,
    output desc_t              replay_desc,

    // OVERFLOW LIST
    output logic                ovf_busy,
    output logic                ovf_walk,
    output logic                ovf_want,
    output logic                ovf_ready,
    output logic [  PARK_W-1:0] ovf_head,
    output logic [BUCKET_W-1:0] ovf_bucket
);

  localparam int COUNT_W = PARK_W + 1;

  logic [    PARK_W-1:0] next_q           [PARK_DEPTH];
  logic [PARK_DEPTH-1:0] free_q;
  logic [  BUCKET_W-1:0] bucket_q         [PARK_DEPTH];
  logic [    PARK_W-1:0] ovf_head_q;
  logic [    PARK_W-1:0] ovf_tail_q;
  logic [   COUNT_W-1:0] ovf_count_q;
  logic [    PARK_W-1:0] ovf_next_head_q;
  logic [    PARK_W-1:0] ovf_next_tail_q;
  logic [   COUNT_W-1:0] ovf_next_count_q;
  logic [           1:0] ovf_fly_q;
  logic                  ovf_walk_q;
  logic                  ovf_start;
  logic                  new_slot;

  // FREE SLOTS
  always_comb begin
    free_valid = |free_q;
    free_slot  = '0;
    for (int p = PARK_DEPTH - 1; p >= 0; p--) begin
      if (free_q[p]) begin
        free_slot = PARK_W'(p);
      end
    end
  end

  assign new_slot = from_tags.park_en && from_tags.park_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      if (new_slot) begin
        free_q[from_tags.park_slot] <= 1'b0;
      end
      if (from_tags.replay_free) begin
        free_q[from_tags.replay_slot] <= 1'b1;
      end
    end
  end

  // DESCRIPTORS
  ndp_ram_1r1w #(
      .WIDTH($bits(desc_t)),
      .DEPTH(PARK_DEPTH)
  ) u_park_ram (
      .clk  (clk),
      .we   (new_slot),
      .waddr(from_tags.park_slot),
      .wdata(from_tags.park_desc),
      .re   (from_tags.replay_grant),
      .raddr(ovf_walk_q ? ovf_head_q : walk_head),
      .rdata(replay_desc)
  );

  // LINKS
  assign walk_next = next_q[walk_head];

  always_ff @(posedge clk) begin
    if (from_tags.park_en && from_tags.park_ovf && ovf_count_q != '0) begin
      next_q[ovf_tail_q] <= from_tags.park_slot;
    end
    if (from_tags.park_en && !from_tags.park_ovf && walk_join) begin
      next_q[walk_join_tail] <= from_tags.park_slot;
    end
    if (from_tags.replay_repark && from_tags.replay_ovf && ovf_next_count_q != '0) begin
      next_q[ovf_next_tail_q] <= from_tags.replay_slot;
    end
    if (from_tags.replay_repark && !from_tags.replay_ovf && walk_repark) begin
      next_q[walk_repark_tail] <= from_tags.replay_slot;
    end
    if (new_slot) begin
      bucket_q[from_tags.park_slot] <= from_tags.alloc_bucket;
    end
  end

  // OVERFLOW LIST
  // Misses that found no MSHR wait here in arrival order. The list replays
  // once an MSHR is free and every MSHR walk has ended, and the misses it
  // cannot place go to a second list that becomes the list after the walk.
  assign ovf_want   = ovf_count_q != '0 && mshr_free;
  assign ovf_start  = ovf_want && !ovf_walk_q && !mshr_busy;
  assign ovf_busy   = ovf_count_q != '0 || ovf_next_count_q != '0 || ovf_walk_q;
  assign ovf_walk   = ovf_walk_q;
  assign ovf_ready  = ovf_count_q != '0;
  assign ovf_head   = ovf_head_q;
  assign ovf_bucket = bucket_q[ovf_head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ovf_walk_q       <= 1'b0;
      ovf_count_q      <= '0;
      ovf_next_count_q <= '0;
      ovf_fly_q        <= '0;
    end else begin
      logic [COUNT_W-1:0] count;
      logic [COUNT_W-1:0] next_count;
      logic [        1:0] fly;
      logic               popped;
      logic               returned;
      logic               reparked;
      count      = ovf_count_q;
      next_count = ovf_next_count_q;
      fly        = ovf_fly_q;
      popped     = from_tags.replay_grant && ovf_walk_q;
      returned   = from_tags.replay_done && from_tags.replay_ovf;
      reparked   = returned && from_tags.replay_repark;
      if (from_tags.park_en && from_tags.park_ovf) begin
        if (count == '0) begin
          ovf_head_q <= from_tags.park_slot;
        end
        ovf_tail_q <= from_tags.park_slot;
        count = count + COUNT_W'(1);
      end
      if (popped) begin
        ovf_head_q <= next_q[ovf_head_q];
        count = count - COUNT_W'(1);
      end
      fly = fly + 2'(popped) - 2'(returned);
      if (reparked) begin
        if (next_count == '0) begin
          ovf_next_head_q <= from_tags.replay_slot;
        end
        ovf_next_tail_q <= from_tags.replay_slot;
        next_count = next_count + COUNT_W'(1);
      end
      if (ovf_start) begin
        ovf_walk_q <= 1'b1;
      end else if (ovf_walk_q && count == '0 && fly == '0) begin
        ovf_walk_q <= 1'b0;
        if (next_count != '0) begin
          ovf_head_q <= (reparked && ovf_next_count_q == '0) ? from_tags.replay_slot
                                                             : ovf_next_head_q;
          ovf_tail_q <= reparked ? from_tags.replay_slot : ovf_next_tail_q;
          count = next_count;
          next_count = '0;
        end
      end
      ovf_count_q      <= count;
      ovf_next_count_q <= next_count;
      ovf_fly_q        <= fly;
    end
  end

endmodule
