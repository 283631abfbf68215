// Simple dual-port RAM wrapper, one write and one read port.
module ndp_ram_1r1w #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

`ifdef NDP_MACROS
  localparam bit MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit MACRO = 1'b0;
`endif

  // MACRO VIEW
  if (MACRO) begin : g_macro
    ndp_ram_1r1w_macro #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_macro (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );

    // BEHAVIOURAL VIEW
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    // A read of the address being written returns the old word.
    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
