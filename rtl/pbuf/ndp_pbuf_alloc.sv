// Cell allocator of the packet buffer: linked free list, prefetch queue and link RAMs.
module ndp_pbuf_alloc
  import ndp_pkg::*;
#(
    parameter int READERS  = 3,
    parameter int PREFETCH = 4
) (
    input logic clk,
    input logic rst_n,

    // CELL SUPPLY
    output logic              cell_valid,
    output logic [CELL_W-1:0] new_cell,
    input  logic              cell_take,

    // CHAIN RETURN
    input logic                     splice_valid,
    input logic [       CELL_W-1:0] splice_head,
    input logic [       CELL_W-1:0] splice_last,
    input logic [FRAME_CELLS_W-1:0] splice_cells,

    // LINK READS
    input  logic [READERS-1:0]             link_re,
    input  logic [READERS-1:0][CELL_W-1:0] link_addr,
    output logic [READERS-1:0][CELL_W-1:0] link_data,

    output logic [CELL_W:0] free_cells
);

  localparam int COUNT_W = CELL_W + 1;
  localparam int QUEUE_W = $clog2(PREFETCH + 1);
  localparam logic [CELL_W-1:0] LAST_CELL = CELL_W'(CELLS - 1);
  localparam logic [QUEUE_W-1:0] QUEUE_FULL = QUEUE_W'(PREFETCH);

  // FREE LIST STATE
  // The list runs from head to tail. While fresh is set, the head and every
  // cell above it have never been handed out and link implicitly to the next
  // cell; each is linked for real as it leaves.
  logic [ CELL_W-1:0] head;
  logic [ CELL_W-1:0] head_next;
  logic [ CELL_W-1:0] tail;
  logic               fresh;
  logic [COUNT_W-1:0] list_count;
  logic [COUNT_W-1:0] list_count_next;
  logic [QUEUE_W-1:0] queue_count;

  logic               pop;
  logic               bump_write;
  logic               list_drained;
  logic               head_is_last_cell;
  logic [ CELL_W-1:0] walk_rdata;
  logic [ CELL_W-1:0] head_link;
  logic               bypass_valid;
  logic [ CELL_W-1:0] bypass_link;

  // LINK WRITE PORT
  logic               link_we;
  logic [ CELL_W-1:0] link_waddr;
  logic [ CELL_W-1:0] link_wdata;

  assign head_is_last_cell = (head == LAST_CELL);
  assign bump_write = fresh && !head_is_last_cell;

  // A splice owns the link write port, so a fresh cell that needs its link
  // written waits for the next cycle.
  assign pop = (list_count != '0) && (queue_count != QUEUE_FULL) && !(bump_write && splice_valid);

  // The link read of the head was issued last cycle; a splice that wrote the
  // same cell in that cycle is taken from the bypass register.
  assign head_link = bypass_valid ? bypass_link : walk_rdata;

  assign list_drained = (list_count == '0) || ((list_count == COUNT_W'(1)) && pop);

  // NEXT HEAD
  // The link RAM output feeds the next read address directly, so the list
  // can be walked one cell a cycle.
  always_comb begin
    head_next = head;
    if (pop) begin
      head_next = bump_write ? head + CELL_W'(1) : head_link;
    end
    if (splice_valid && list_drained) begin
      head_next = splice_head;
    end
  end

  always_comb begin
    list_count_next = list_count;
    if (pop) begin
      list_count_next = list_count_next - COUNT_W'(1);
    end
    if (splice_valid) begin
      list_count_next = list_count_next + COUNT_W'(splice_cells);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head         <= '0;
      tail         <= LAST_CELL;
      fresh        <= 1'b1;
      list_count   <= COUNT_W'(CELLS);
      bypass_valid <= 1'b0;
      bypass_link  <= '0;
    end else begin
      head         <= head_next;
      list_count   <= list_count_next;
      bypass_valid <= splice_valid && (tail == head_next);
      bypass_link  <= splice_head;
      if (pop && head_is_last_cell) begin
        fresh <= 1'b0;
      end
      if (splice_valid) begin
        tail <= splice_last;
      end
    end
  end

  // LINK WRITES
  assign link_we    = splice_valid || (pop && bump_write);
  assign link_waddr = splice_valid ? tail : head;
  assign link_wdata = splice_valid ? splice_head : head + CELL_W'(1);

  // PREFETCH QUEUE
  // Pushes are gated by the registered count, so the queue's own ready is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  ndp_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(PREFETCH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pop),
      .in_ready (),
      .in_data  (head),
      .out_valid(cell_valid),
      .out_ready(cell_take),
      .out_data (new_cell),
      .count    (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // FREE COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_cells <= COUNT_W'(CELLS);
    end else begin
      free_cells <= free_cells
                  + (splice_valid ? COUNT_W'(splice_cells) : COUNT_W'(0))
                  - (cell_take ? COUNT_W'(1) : COUNT_W'(0));
    end
  end

  // LINK RAMS
  // One copy for the walker and one per reader, all written together.
  ndp_ram_1r1w #(
      .WIDTH(CELL_W),
      .DEPTH(CELLS)
  ) u_walk_link (
      .clk  (clk),
      .we   (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata),
      .re   (1'b1),
      .raddr(head_next),
      .rdata(walk_rdata)
  );

  for (genvar reader = 0; reader < READERS; reader++) begin : g_link
    ndp_ram_1r1w #(
        .WIDTH(CELL_W),
        .DEPTH(CELLS)
    ) u_link (
        .clk  (clk),
        .we   (link_we),
        .waddr(link_waddr),
        .wdata(link_wdata),
        .re   (link_re[reader]),
        .raddr(link_addr[reader]),
        .rdata(link_data[reader])
    );
  end

endmodule
