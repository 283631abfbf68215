// AXI4-Lite slave channel set, 32-bit data.
interface ndp_axil_if (
  // Clock and reset serve the checkers bound where the interface is instantiated.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk,
  input logic rst_n
  /* verilator lint_on UNUSEDSIGNAL */
);
  import ndp_pkg::*;

  logic                   awvalid;
  logic                   awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic                   wvalid;
  logic                   wready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [3:0]             wstrb;
  logic                   bvalid;
  logic                   bready;
  logic [1:0]             bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic                   rvalid;
  logic                   rready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [1:0]             rresp;

  modport slave (input awvalid, input awaddr, output awready,
                 input wvalid, input wdata, input wstrb, output wready,
                 output bvalid, output bresp, input bready,
                 input arvalid, input araddr, output arready,
                 output rvalid, output rdata, output rresp, input rready);
  modport mon (input awvalid, input awaddr, input awready,
               input wvalid, input wdata, input wstrb, input wready,
               input bvalid, input bresp, input bready,
               input arvalid, input araddr, input arready,
               input rvalid, input rdata, input rresp, input rready);
endinterface
