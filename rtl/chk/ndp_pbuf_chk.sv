// Packet buffer rules: cells are free or in one chain, and none are lost.
module ndp_pbuf_chk
  import ndp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CELL SUPPLY AND RETURN
    input logic                     cell_take,
    input logic [       CELL_W-1:0] new_cell,
    input logic                     splice_valid,
    input logic [       CELL_W-1:0] splice_head,
    input logic [       CELL_W-1:0] splice_last,
    input logic [FRAME_CELLS_W-1:0] splice_cells,
    input logic [         CELL_W:0] free_cells,

    // ALLOCATOR
    input logic              pop,
    input logic [CELL_W-1:0] pop_cell,
    input logic [  CELL_W:0] list_count,
    input logic [       2:0] queue_count,

    // FRAME DONE
    input logic                     done,
    input logic [       CELL_W-1:0] done_handle,
    input logic [FRAME_CELLS_W-1:0] done_cells,

    // WRITE PORT
    input logic       wr_valid,
    input logic       wr_ready,
    input logic       wr_last,
    input logic [6:0] wr_bytes,

    // READ REQUESTS AND FREE PORT
    input logic [       2:0]             req_take,
    input logic [       2:0][CELL_W-1:0] req_cell,
    input logic                          free_valid,
    input logic                          free_ready,
    input logic [CELL_W-1:0]             free_handle
);

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  // SHADOW STATE
  // Every cell is marked free or live. Cells taken by the writer are kept per
  // frame until the frame is done, then filed under its handle. The queues
  // are updated in place, so blocking assignments are used for them.
  /* verilator lint_off BLKSEQ */
  logic [        CELLS-1:0] free_map;
  logic [         CELL_W:0] free_total;
  logic                     splice_ok;
  logic                     splice_checked;
  logic [       CELL_W-1:0] frame_cells    [$];
  logic [FRAME_CELLS_W-1:0] frame_size;
  logic [       CELL_W-1:0] chain          [int][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      free_map       <= '1;
      free_total     <= (CELL_W + 1)'(CELLS);
      splice_ok      <= 1'b1;
      splice_checked <= 1'b0;
      frame_cells.delete();
      chain.delete();
      frame_size <= '0;
    end else begin
      splice_checked <= splice_valid;
      splice_ok      <= 1'b1;

      if (done) begin
        chain[int'(done_handle)] = frame_cells;
        frame_cells.delete();
      end

      if (cell_take) begin
        free_map[new_cell] <= 1'b0;
        frame_cells.push_back(new_cell);
      end
      frame_size <= FRAME_CELLS_W'(frame_cells.size());

      if (splice_valid) begin
        if (!chain.exists(int'(splice_head))) begin
          splice_ok <= 1'b0;
        end else begin
          if ((chain[int'(splice_head)].size() != int'(splice_cells)) ||
              (chain[int'(splice_head)][$] != splice_last)) begin
            splice_ok <= 1'b0;
          end
          foreach (chain[int'(splice_head)][position]) begin
            if (free_map[chain[int'(splice_head)][position]]) begin
              splice_ok <= 1'b0;
            end
            free_map[chain[int'(splice_head)][position]] <= 1'b1;
          end
          chain.delete(int'(splice_head));
        end
      end

      free_total <= free_total + (splice_valid ? (CELL_W + 1)'(splice_cells) : '0)
                  - (cell_take ? (CELL_W + 1)'(1) : '0);
    end
  end

  /* verilator lint_on BLKSEQ */

  // PREFETCH QUEUE SHADOW
  // Cells popped from the free list stay free until the writer takes them.
  logic [CELLS-1:0] queued_map;
  logic [CELLS-1:0] listed_map;

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_map <= '0;
    end else begin
      if (pop) begin
        queued_map[pop_cell] <= 1'b1;
      end
      if (cell_take) begin
        queued_map[new_cell] <= 1'b0;
      end
    end
  end

  assign listed_map = free_map & ~queued_map;

  // CELL OWNERSHIP
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cell_take |-> free_map[new_cell]);

  a_splice_live_chain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) splice_checked |-> splice_ok);

  a_read_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (req_take[0] |-> !free_map[req_cell[0]]) and
    (req_take[1] |-> !free_map[req_cell[1]]) and
    (req_take[2] |-> !free_map[req_cell[2]]));

  a_pop_listed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> listed_map[pop_cell]);

  a_take_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cell_take |-> queued_map[new_cell]);

  // CELL COUNT
  a_list_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (list_count == (CELL_W + 1)'($countones(listed_map))) &&
    ((CELL_W + 1)'(queue_count) == (CELL_W + 1)'($countones(queued_map))));

  a_free_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) free_cells == free_total);

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    free_cells <= (CELL_W + 1)'(CELLS));

  // WRITE PORT
  a_last_bytes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    wr_valid && wr_last |-> (wr_bytes != '0) && (wr_bytes <= 7'(KEEP_W)));

  a_done_cells :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    done |-> done_cells == frame_size);

  // READY IN RESET
  // The readies close at the first edge of reset, as the valids of every unit
  // do, so the rule holds from the second cycle of reset on.
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !wr_ready && !free_ready);

  // The sampled rst_n keeps an attempt from starting at a reset edge, where
  // the disable can already see the testbench release rst_n.
  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && free_valid && !free_ready |=> free_valid && $stable(
      free_handle
  ));

endmodule

bind ndp_pbuf ndp_pbuf_chk u_pbuf_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cell_take   (cell_take),
    .new_cell    (new_cell),
    .splice_valid(splice_valid),
    .splice_head (splice_head),
    .splice_last (splice_last),
    .splice_cells(splice_cells),
    .free_cells  (free_cells),
    .pop         (u_alloc.pop),
    .pop_cell    (u_alloc.head),
    .list_count  (u_alloc.list_count),
    .queue_count (u_alloc.queue_count),
    .done        (wr.done),
    .done_handle (wr.done_handle),
    .done_cells  (wr.done_cells),
    .wr_valid    (wr.valid),
    .wr_ready    (wr.ready),
    .wr_last     (wr.last),
    .wr_bytes    (wr.bytes),
    .req_take    (req_valid & req_ready),
    .req_cell    ({hdr_rd.req_cell, egress_rd.req_cell, scan_rd.req_cell}),
    .free_valid  (free.valid),
    .free_ready  (free.ready),
    .free_handle (free.data)
);
