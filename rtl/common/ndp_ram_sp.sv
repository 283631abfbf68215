// Single-port RAM wrapper, one access a cycle.
module ndp_ram_sp #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef NDP_MACROS
  localparam bit MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit MACRO = 1'b0;
`endif

  // MACRO VIEW
  if (MACRO) begin : g_macro
    ndp_ram_sp_macro #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_macro (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // BEHAVIOURAL VIEW
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
