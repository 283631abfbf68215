// Job queue of one engine with a second read cursor for the prefetch.
module ndp_scan_jobs #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // COMMANDS IN
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    // HEAD (DECISION AND VERDICT)
    output logic             head_valid,
    input  logic             head_pop,
    output logic [WIDTH-1:0] head_data,

    // CURSOR (PREFETCH)
    output logic             next_valid,
    input  logic             next_take,
    output logic [WIDTH-1:0] next_data,
    input  logic             rewind,      // cursor back to the head

    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [  WIDTH-1:0] mem                                           [DEPTH];
  logic [  PTR_W-1:0] wr_ptr;
  logic [  PTR_W-1:0] head_ptr;
  logic [  PTR_W-1:0] next_ptr;
  logic [COUNT_W-1:0] pending;  // entries the cursor has not passed
  logic               push;
  logic               bypass;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + PTR_W'(1);
  endfunction

  // HANDSHAKES
  // An entry arriving while the cursor has caught up is offered to the
  // prefetch in the same cycle.
  assign in_ready   = (count != FULL);
  assign push       = in_valid && in_ready;
  assign head_valid = (count != '0);
  assign head_data  = mem[head_ptr];
  assign bypass     = (pending == '0);
  assign next_valid = bypass ? push : 1'b1;
  assign next_data  = bypass ? in_data : mem[next_ptr];

  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= in_data;
    end
  end

  // POINTERS
  // The head is popped only after its job was handed to the prefetch, so the
  // cursor never trails the head except through a rewind.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr   <= '0;
      head_ptr <= '0;
      next_ptr <= '0;
      count    <= '0;
      pending  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= advance(wr_ptr);
      end
      if (head_pop) begin
        head_ptr <= advance(head_ptr);
      end
      count <= count + COUNT_W'(push) - COUNT_W'(head_pop);

      if (rewind) begin
        next_ptr <= head_ptr;
        pending  <= count + COUNT_W'(push);
      end else begin
        if (next_take) begin
          next_ptr <= advance(next_ptr);
        end
        pending <= pending + COUNT_W'(push) - COUNT_W'(next_take);
      end
    end
  end

endmodule
