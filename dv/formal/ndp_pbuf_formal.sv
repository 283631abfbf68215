// Proof harness of the packet buffer: free write port and frame returns.
module ndp_pbuf_formal
  import ndp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              wr_valid,
    input logic              wr_last,
    input logic [       6:0] wr_bytes,
    input logic              free_valid,
    input logic [CELL_W-1:0] free_handle
);

  localparam int QUEUE_DEPTH = 4;
  localparam logic [CELL_W-1:0] LAST_CELL = CELL_W'(CELLS - 1);

  logic started = 1'b0;
  logic [CELL_W:0] free_cells;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // RESET IN THE FIRST CYCLE ONLY
  always_comb begin
    assume (rst_n == started);
  end

  ndp_pbuf_wr_if wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_pbuf_rd_if #(.TAG_W(ENGINE_W)) scan_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_pbuf_rd_if #(.TAG_W(1)) egress_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_pbuf_rd_if #(.TAG_W(1)) hdr_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_hs_if #(.T(logic [CELL_W-1:0])) free (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_ptab_if ptab (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // WRITE PORT
  // Beat data never steers a cell, so it is held at zero.
  assign wr.valid = wr_valid;
  assign wr.last  = wr_last;
  assign wr.bytes = wr_bytes;
  assign wr.data  = '0;

  // FRAME RETURNS
  // Which handles may be returned is assumed in the bound checker.
  assign free.valid = free_valid;
  assign free.data  = free_handle;

  // UNUSED PORTS
  // Beat reads and the packet table do not touch the free list or the link
  // words, so they are left idle.
  assign scan_rd.req_valid   = 1'b0;
  assign scan_rd.req_cell    = '0;
  assign scan_rd.req_beat    = '0;
  assign scan_rd.req_tag     = '0;
  assign egress_rd.req_valid = 1'b0;
  assign egress_rd.req_cell  = '0;
  assign egress_rd.req_beat  = '0;
  assign egress_rd.req_tag   = '0;
  assign hdr_rd.req_valid    = 1'b0;
  assign hdr_rd.req_cell     = '0;
  assign hdr_rd.req_beat     = '0;
  assign hdr_rd.req_tag      = '0;
  assign ptab.wr_valid       = 1'b0;
  assign ptab.wr_handle      = '0;
  assign ptab.wr_job_en      = 1'b0;
  assign ptab.wr_job         = '0;
  assign ptab.wr_next_en     = 1'b0;
  assign ptab.wr_next        = '0;
  assign ptab.rd_valid       = 1'b0;
  assign ptab.rd_handle      = '0;

  ndp_pbuf u_pbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr        (wr),
      .scan_rd   (scan_rd),
      .egress_rd (egress_rd),
      .hdr_rd    (hdr_rd),
      .free      (free),
      .ptab      (ptab),
      .free_cells(free_cells)
  );


  // DESIGN STATE
  logic                     pop;
  logic                     take;
  logic [       CELL_W-1:0] new_cell;
  logic [       CELL_W-1:0] head;
  logic [       CELL_W-1:0] tail;
  logic                     fresh;
  logic [         CELL_W:0] list_count;
  logic [              2:0] queue_count;
  logic [              1:0] queue_read;
  logic [       CELL_W-1:0] head_link;
  logic                     done;
  logic [       CELL_W-1:0] done_handle;
  logic [FRAME_CELLS_W-1:0] done_cells;
  logic                     first;
  logic [       CELL_W-1:0] frame_handle;
  logic [       CELL_W-1:0] frame_cell;
  logic [FRAME_CELLS_W-1:0] frame_cells;
  logic [       CELL_W-1:0] frame_last;
  logic                     free_take;
  logic                     splice;
  logic [       CELL_W-1:0] splice_head;
  logic [       CELL_W-1:0] splice_last;
  logic [FRAME_CELLS_W-1:0] splice_cells;

  logic [CELLS-1:0][CELL_W-1:0]                 link;
  logic [CELLS-1:0][CELL_W+FRAME_CELLS_W-1:0]   meta;
  logic [QUEUE_DEPTH-1:0][CELL_W-1:0]           queue;

  assign pop          = u_pbuf.u_alloc.pop;
  assign take         = u_pbuf.cell_take;
  assign new_cell     = u_pbuf.new_cell;
  assign head         = u_pbuf.u_alloc.head;
  assign tail         = u_pbuf.u_alloc.tail;
  assign fresh        = u_pbuf.u_alloc.fresh;
  assign list_count   = u_pbuf.u_alloc.list_count;
  assign queue_count  = u_pbuf.u_alloc.queue_count;
  assign queue_read   = u_pbuf.u_alloc.u_queue.rd_ptr;
  assign head_link    = u_pbuf.u_alloc.head_link;
  assign done         = wr.done;
  assign done_handle  = wr.done_handle;
  assign done_cells   = wr.done_cells;
  assign first        = u_pbuf.u_wr.first;
  assign frame_handle = u_pbuf.u_wr.handle;
  assign frame_cell   = u_pbuf.u_wr.cur_cell;
  assign frame_cells  = u_pbuf.u_wr.cells;
  assign frame_last   = u_pbuf.u_wr.meta_last;
  assign free_take    = u_pbuf.free_take;
  assign splice       = u_pbuf.splice_valid;
  assign splice_head  = u_pbuf.splice_head;
  assign splice_last  = u_pbuf.splice_last;
  assign splice_cells = u_pbuf.splice_cells;

  for (genvar c = 0; c < CELLS; c++) begin : g_link
    assign link[c] = u_pbuf.u_alloc.u_walk_link.g_array.mem[c];
    assign meta[c] = u_pbuf.u_meta.g_array.mem[c];
  end

  for (genvar q = 0; q < QUEUE_DEPTH; q++) begin : g_queue
    assign queue[q] = u_pbuf.u_alloc.u_queue.g_flops.mem[q];
  end

  // SHADOW STATE
  // Every cell has one place, a rank in it (position in the free list or
  // prefetch queue, or in its frame) and, in a frame handed out, an owner.
  typedef enum logic [1:0] {
    AT_LIST,
    AT_QUEUE,
    AT_FRAME,
    AT_PACKET
  } place_e;

  place_e [CELLS-1:0]             place;
  logic   [CELLS-1:0][CELL_W-1:0] rank;
  logic   [CELLS-1:0][CELL_W-1:0] owner;
  logic   [CELLS-1:0]             live;  // handle of a frame not yet returned
  logic   [CELLS-1:0]             leaving;  // handle being spliced back

  // COUNTS AND PACKET SHAPES
  logic [CELL_W:0] in_list;
  logic [CELL_W:0] in_queue;
  logic [CELL_W:0] in_frame;
  logic [CELLS-1:0][CELL_W:0] packet_cells;
  logic [CELLS-1:0][CELL_W-1:0] packet_last;

  always_comb begin
    in_list      = '0;
    in_queue     = '0;
    in_frame     = '0;
    packet_cells = '0;
    packet_last  = '0;
    for (int c = 0; c < CELLS; c++) begin
      in_list  += (CELL_W + 1)'(place[c] == AT_LIST);
      in_queue += (CELL_W + 1)'(place[c] == AT_QUEUE);
      in_frame += (CELL_W + 1)'(place[c] == AT_FRAME);
    end
    for (int h = 0; h < CELLS; h++) begin
      for (int c = 0; c < CELLS; c++) begin
        if (place[c] == AT_PACKET && owner[c] == CELL_W'(h)) begin
          packet_cells[h] += (CELL_W + 1)'(1);
        end
      end
      for (int c = 0; c < CELLS; c++) begin
        if (place[c] == AT_PACKET && owner[c] == CELL_W'(h) &&
            (CELL_W + 1)'(rank[c]) == packet_cells[h] - (CELL_W + 1)'(1)) begin
          packet_last[h] = CELL_W'(c);
        end
      end
    end
  end

  // ENVIRONMENT
  // Only a frame handed out and not yet returned comes back, once.
  always_comb begin
    if (rst_n && free_valid) begin
      assume (live[free_handle]);
    end
  end

  // SHADOW UPDATE
  logic [CELL_W:0] list_after_pop;

  assign list_after_pop = list_count - (CELL_W + 1)'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place   <= {CELLS{AT_LIST}};
      owner   <= '0;
      live    <= '0;
      leaving <= '0;
      for (int c = 0; c < CELLS; c++) begin
        rank[c] <= CELL_W'(c);
      end
    end else begin
      for (int c = 0; c < CELLS; c++) begin
        unique case (place[c])
          AT_LIST: begin
            if (pop) begin
              rank[c] <= rank[c] - CELL_W'(1);
            end
          end
          AT_QUEUE: begin
            if (take) begin
              rank[c] <= rank[c] - CELL_W'(1);
            end
          end
          AT_FRAME: begin
            if (done) begin
              place[c] <= AT_PACKET;
              owner[c] <= done_handle;
            end
          end
          default: begin
            if (splice && owner[c] == splice_head) begin
              place[c] <= AT_LIST;
              rank[c]  <= CELL_W'(list_after_pop) + rank[c];
            end
          end
        endcase
      end
      if (pop) begin
        place[head] <= AT_QUEUE;
        rank[head]  <= CELL_W'(in_queue) - CELL_W'(take);
      end
      if (take) begin
        place[new_cell] <= AT_FRAME;
        rank[new_cell]  <= done ? '0 : CELL_W'(in_frame);
      end
      if (done) begin
        live[done_handle] <= 1'b1;
      end
      if (free_take) begin
        live[free_handle]    <= 1'b0;
        leaving[free_handle] <= 1'b1;
      end
      if (splice) begin
        leaving[splice_head] <= 1'b0;
      end
    end
  end

  // OWNERSHIP
  // A cell leaves the free list, the queue or a frame only from its own
  // place, and a returned frame brings back exactly its own cells.
  always_comb begin
    if (rst_n) begin
      if (pop) begin
        assert (place[head] == AT_LIST);
      end
      if (take) begin
        assert (place[new_cell] == AT_QUEUE && rank[new_cell] == '0);
      end
      if (done) begin
        assert (place[done_handle] == AT_FRAME && rank[done_handle] == '0);
        assert (FRAME_CELLS_W'(in_frame) == done_cells);
        assert (!live[done_handle] && !leaving[done_handle]);
      end
      if (splice) begin
        assert (leaving[splice_head]);
        assert (place[splice_head] == AT_PACKET && owner[splice_head] == splice_head);
        assert (FRAME_CELLS_W'(packet_cells[splice_head]) == splice_cells);
        assert (packet_last[splice_head] == splice_last);
      end
    end
  end

  // INDUCTION INVARIANTS
  // The cells in allocation order (frame, queue, free list) are chained by
  // their links, the fresh cells above the head by their numbers, and every
  // frame handed out keeps its chain, first cell and metadata.
  function automatic logic [CELL_W-1:0] next_of(input logic [CELL_W-1:0] index);
    if (fresh && index >= head && index != LAST_CELL) begin
      return index + CELL_W'(1);
    end
    return link[index];
  endfunction

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CELLS; c++) begin
        for (int other = 0; other < CELLS; other++) begin
          if (other != c && place[c] == place[other] && rank[c] == rank[other]) begin
            assert (place[c] == AT_PACKET && owner[c] != owner[other]);
          end
        end
        unique case (place[c])
          AT_LIST: begin
            assert ((CELL_W + 1)'(rank[c]) < list_count);
            if ((CELL_W + 1)'(rank[c]) + (CELL_W + 1)'(1) < list_count) begin
              assert (place[next_of(CELL_W'(c))] == AT_LIST &&
                      rank[next_of(CELL_W'(c))] == rank[c] + CELL_W'(1));
            end else begin
              assert (tail == CELL_W'(c));
            end
            if (fresh && CELL_W'(c) >= head) begin
              assert (rank[c] == CELL_W'(c) - head);
            end
          end
          AT_QUEUE: begin
            assert ((CELL_W + 1)'(rank[c]) < in_queue);
            assert (queue[queue_read+2'(rank[c])] == CELL_W'(c));
            if ((CELL_W + 1)'(rank[c]) + (CELL_W + 1)'(1) < in_queue) begin
              assert (place[link[c]] == AT_QUEUE && rank[link[c]] == rank[c] + CELL_W'(1));
            end else if (list_count != '0) begin
              assert (link[c] == head);
            end else begin
              assert (tail == CELL_W'(c));
            end
            assert (!fresh || CELL_W'(c) < head);
          end
          AT_FRAME: begin
            assert ((CELL_W + 1)'(rank[c]) < in_frame);
            if ((CELL_W + 1)'(rank[c]) + (CELL_W + 1)'(1) < in_frame) begin
              assert (place[link[c]] == AT_FRAME && rank[link[c]] == rank[c] + CELL_W'(1));
            end else if (!done) begin
              assert (frame_cell == CELL_W'(c));
              if (in_queue != '0) begin
                assert (place[link[c]] == AT_QUEUE && rank[link[c]] == '0);
              end else if (list_count != '0) begin
                assert (link[c] == head);
              end else begin
                assert (tail == CELL_W'(c));
              end
            end else begin
              assert (frame_last == CELL_W'(c));
            end
            assert (!fresh || CELL_W'(c) < head);
          end
          default: begin
            assert (live[owner[c]] || leaving[owner[c]]);
            assert ((CELL_W + 1)'(rank[c]) < packet_cells[owner[c]]);
            if ((CELL_W + 1)'(rank[c]) + (CELL_W + 1)'(1) < packet_cells[owner[c]]) begin
              assert (place[link[c]] == AT_PACKET && owner[link[c]] == owner[c] &&
                      rank[link[c]] == rank[c] + CELL_W'(1));
            end
            assert (!fresh || CELL_W'(c) < head);
          end
        endcase
      end

      // Counts
      assert (list_count == in_list);
      assert ((CELL_W + 1)'(queue_count) == in_queue);
      assert (free_cells == in_list + in_queue);

      // Prefetch queue pointers
      assert (queue_count <= 3'(QUEUE_DEPTH));
      assert (u_pbuf.u_alloc.u_queue.wr_ptr == queue_read + 2'(queue_count));

      // Free list ends
      if (list_count != '0) begin
        assert (place[head] == AT_LIST && rank[head] == '0);
        if (!(fresh && head != LAST_CELL)) begin
          assert (head_link == link[head]);
        end
      end
      if (list_count == '0 && in_queue == '0 && (in_frame == '0 || done)) begin
        assert ((place[tail] == AT_PACKET &&
                 (CELL_W + 1)'(rank[tail]) + (CELL_W + 1)'(1) == packet_cells[owner[tail]]) ||
                (place[tail] == AT_FRAME && (CELL_W + 1)'(rank[tail]) + (CELL_W + 1)'(1) == in_frame));
      end

      // Frame in progress
      if (first) begin
        assert (u_pbuf.u_wr.beat == '0);
        assert (in_frame == '0 || done);
      end else begin
        assert (in_frame != '0 && !done);
        assert (place[frame_handle] == AT_FRAME && rank[frame_handle] == '0);
        assert (FRAME_CELLS_W'(in_frame) == frame_cells);
      end
      if (done) begin
        assert (in_frame != '0);
      end

      // Frames handed out
      for (int h = 0; h < CELLS; h++) begin
        assert (!(live[h] && leaving[h]));
        if (live[h] || leaving[h]) begin
          assert (place[h] == AT_PACKET && owner[h] == CELL_W'(h) && rank[h] == '0);
          assert (meta[h] == {packet_last[h], FRAME_CELLS_W'(packet_cells[h])});
        end
        if (leaving[h]) begin
          assert (u_pbuf.free_stage_valid && u_pbuf.free_stage_handle == CELL_W'(h));
        end
      end
      if (u_pbuf.free_stage_valid) begin
        assert (leaving[u_pbuf.free_stage_handle]);
        assert (u_pbuf.meta_rdata == {packet_last[u_pbuf.free_stage_handle],
                                      FRAME_CELLS_W'(packet_cells[u_pbuf.free_stage_handle])});
      end
    end
  end

endmodule
