// First-word fall-through FIFO, flops when small and a RAM when large.
module ndp_fifo #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int RAM_BITS = 4096;
  localparam bit USE_RAM = (WIDTH * DEPTH) > RAM_BITS;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic             push;
  logic             pop;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] rd_ptr_next;

  // HANDSHAKES
  // A full FIFO takes a word only in a cycle that also pops one.
  assign pop      = out_valid && out_ready;
  assign in_ready = (count != FULL) || pop;
  assign push     = in_valid && in_ready;

  // OCCUPANCY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push && !pop) begin
      count <= count + COUNT_W'(1);
    end else if (pop && !push) begin
      count <= count - COUNT_W'(1);
    end
  end

  // WRITE POINTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
    end else if (push) begin
      wr_ptr <= (wr_ptr == LAST_PTR) ? '0 : wr_ptr + PTR_W'(1);
    end
  end

  assign rd_ptr_next = (rd_ptr == LAST_PTR) ? '0 : rd_ptr + PTR_W'(1);

  if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // STORAGE
    always_ff @(posedge clk) begin
      if (push) begin
        mem[wr_ptr] <= in_data;
      end
    end

    // READ POINTER
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_ptr <= '0;
      end else if (pop) begin
        rd_ptr <= rd_ptr_next;
      end
    end

    assign out_valid = (count != '0);
    assign out_data  = mem[rd_ptr];

  end else begin : g_ram

    logic [COUNT_W-1:0] ram_count;  // written and not yet read
    logic               ram_re;
    logic [  WIDTH-1:0] ram_rdata;
    logic               rd_pending;
    logic [        1:0] head_count;
    logic [  WIDTH-1:0] head_data                              [2];

    ndp_ram_1r1w #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(PTR_W)
    ) u_ram (
        .clk  (clk),
        .we   (push),
        .waddr(wr_ptr),
        .wdata(in_data),
        .re   (ram_re),
        .raddr(rd_ptr),
        .rdata(ram_rdata)
    );

    // PREFETCH
    // Keep the head buffer plus the read in flight at two words or fewer.
    assign ram_re = (ram_count != '0) &&
                    ({1'b0, head_count} + {2'b00, rd_pending} < 3'd2 + {2'b00, pop});

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ram_count  <= '0;
        rd_ptr     <= '0;
        rd_pending <= 1'b0;
      end else begin
        rd_pending <= ram_re;
        if (ram_re) begin
          rd_ptr <= rd_ptr_next;
        end
        if (push && !ram_re) begin
          ram_count <= ram_count + COUNT_W'(1);
        end else if (ram_re && !push) begin
          ram_count <= ram_count - COUNT_W'(1);
        end
      end
    end

    // HEAD BUFFER
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_count <= '0;
      end else begin
        head_count <= head_count + {1'b0, rd_pending} - {1'b0, pop};
      end
    end

    always_ff @(posedge clk) begin
      if (pop) begin
        head_data[0] <= head_data[1];
      end
      if (rd_pending) begin
        if (head_count == 2'd0 || (head_count == 2'd1 && pop)) begin
          head_data[0] <= ram_rdata;
        end else begin
          head_data[1] <= ram_rdata;
        end
      end
    end

    assign out_valid = (head_count != '0);
    assign out_data  = head_data[0];

  end

endmodule
