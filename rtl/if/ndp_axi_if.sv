// AXI4 master channel set, 512-bit data.
interface ndp_axi_if (
  // Clock and reset serve the checkers bound where the interface is instantiated.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk,
  input logic rst_n
  /* verilator lint_on UNUSEDSIGNAL */
);
  import ndp_pkg::*;

  // WRITE ADDRESS
  logic                  awvalid;
  logic                  awready;
  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;

  // WRITE DATA
  logic                  wvalid;
  logic                  wready;
  logic [DATA_W-1:0]     wdata;
  logic [KEEP_W-1:0]     wstrb;
  logic                  wlast;

  // WRITE RESPONSE
  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;

  // READ ADDRESS
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;

  // READ DATA
  logic                  rvalid;
  logic                  rready;
  logic [AXI_ID_W-1:0]   rid;
  logic [DATA_W-1:0]     rdata;
  logic [1:0]            rresp;
  logic                  rlast;

  modport master (output awvalid, output awid, output awaddr, output awlen, output awsize,
                  output awburst, input awready,
                  output wvalid, output wdata, output wstrb, output wlast, input wready,
                  input bvalid, input bid, input bresp, output bready,
                  output arvalid, output arid, output araddr, output arlen, output arsize,
                  output arburst, input arready,
                  input rvalid, input rid, input rdata, input rresp, input rlast, output rready);
  modport slave (input awvalid, input awid, input awaddr, input awlen, input awsize,
                 input awburst, output awready,
                 input wvalid, input wdata, input wstrb, input wlast, output wready,
                 output bvalid, output bid, output bresp, input bready,
                 input arvalid, input arid, input araddr, input arlen, input arsize,
                 input arburst, output arready,
                 output rvalid, output rid, output rdata, output rresp, output rlast, input rready);
  modport mon (input awvalid, input awid, input awaddr, input awlen, input awsize,
               input awburst, input awready,
               input wvalid, input wdata, input wstrb, input wlast, input wready,
               input bvalid, input bid, input bresp, input bready,
               input arvalid, input arid, input araddr, input arlen, input arsize,
               input arburst, input arready,
               input rvalid, input rid, input rdata, input rresp, input rlast, input rready);
endinterface
