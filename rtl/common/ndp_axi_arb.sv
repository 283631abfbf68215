// DRAM master arbiter between the flow cache and the image loader.
module ndp_axi_arb
  import ndp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic loader_first, // scanning paused for a table swap

    ndp_axi_if.slave  flow,
    ndp_axi_if.slave  loader,
    ndp_axi_if.master dram
);

  localparam int AR_W = AXI_ID_W + AXI_ADDR_W + 8 + 3 + 2;
  localparam int AW_W = AR_W;
  localparam int W_W = DATA_W + KEEP_W + 1;
  localparam int B_W = AXI_ID_W + 2;
  localparam int SLICE = 2;
  localparam int SLICE_W = $clog2(SLICE + 1);
  localparam int CLIENTS = 2;
  localparam int FLOW = 0;
  localparam int LOADER = 1;
  localparam int ID_CLIENT = AXI_ID_W - 1;

  // Every slice takes a beat only while it has a free entry by its registered
  // count, so no ready travels combinationally through the arbiter and the
  // slices' own ready outputs are left open.
  /* verilator lint_off PINCONNECTEMPTY */

  // READ ADDRESS
  logic [CLIENTS-1:0]           ar_req;
  logic [CLIENTS-1:0]           ar_grant;
  logic [CLIENTS-1:0][AR_W-1:0] ar_data;
  logic [   AR_W-1:0]           ar_pick;
  logic                         ar_space;
  logic                         ar_push;
  logic [SLICE_W-1:0]           ar_count;

  assign ar_data[FLOW] = {flow.arid, flow.araddr, flow.arlen, flow.arsize, flow.arburst};
  assign ar_data[LOADER] = {
    loader.arid, loader.araddr, loader.arlen, loader.arsize, loader.arburst
  };

  // Round robin, but the loader goes first while scanning waits for its
  // rows. Misses still go out whenever the loader has no burst to issue.
  assign ar_space = (ar_count != SLICE_W'(SLICE));
  assign ar_req = (loader_first && loader.arvalid) ? CLIENTS'(1 << LOADER) :
                  {loader.arvalid, flow.arvalid};
  assign ar_push = ar_space && (|ar_req);
  assign ar_pick = ar_grant[LOADER] ? ar_data[LOADER] : ar_data[FLOW];

  assign flow.arready = ar_space && ar_grant[FLOW];
  assign loader.arready = ar_space && ar_grant[LOADER];

  ndp_rr_arb #(
      .N(CLIENTS)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ar_req),
      .advance(ar_space),
      .grant  (ar_grant)
  );

  ndp_fifo #(
      .WIDTH(AR_W),
      .DEPTH(SLICE)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_push),
      .in_ready (),
      .in_data  (ar_pick),
      .out_valid(dram.arvalid),
      .out_ready(dram.arready),
      .out_data ({dram.arid, dram.araddr, dram.arlen, dram.arsize, dram.arburst}),
      .count    (ar_count)
  );

  // READ DATA
  // The R channel is registered before the clients' ID matching: an output
  // register with a skid register behind it, so the data the clients see
  // comes from one flop. The top ID bit names the client, so each client's
  // reads return in order.
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [DATA_W-1:0]   data;
    logic [1:0]          resp;
    logic                last;
  } r_beat_t;

  r_beat_t r_in;
  r_beat_t r_out;
  r_beat_t r_skid;
  logic    r_out_valid;
  logic    r_skid_valid;
  logic    r_in_fire;
  logic    r_take;
  logic    r_out_free;

  assign r_in        = '{id: dram.rid, data: dram.rdata, resp: dram.rresp, last: dram.rlast};
  assign dram.rready = rst_n && !r_skid_valid;
  assign r_in_fire   = dram.rvalid && dram.rready;
  assign r_take      = r_out_valid && (r_out.id[ID_CLIENT] ? loader.rready : flow.rready);
  assign r_out_free  = !r_out_valid || r_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_out_valid  <= 1'b0;
      r_skid_valid <= 1'b0;
    end else if (r_out_free) begin
      r_out_valid  <= r_skid_valid || r_in_fire;
      r_skid_valid <= 1'b0;
    end else if (r_in_fire) begin
      r_skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (r_out_free) begin
      r_out <= r_skid_valid ? r_skid : r_in;
    end
    if (r_in_fire && !r_out_free) begin
      r_skid <= r_in;
    end
  end

  assign flow.rvalid   = r_out_valid && !r_out.id[ID_CLIENT];
  assign loader.rvalid = r_out_valid && r_out.id[ID_CLIENT];

  assign flow.rid      = r_out.id;
  assign flow.rdata    = r_out.data;
  assign flow.rresp    = r_out.resp;
  assign flow.rlast    = r_out.last;
  assign loader.rid    = r_out.id;
  assign loader.rdata  = r_out.data;
  assign loader.rresp  = r_out.resp;
  assign loader.rlast  = r_out.last;

  // WRITE ADDRESS
  logic [SLICE_W-1:0] aw_count;

  assign flow.awready = (aw_count != SLICE_W'(SLICE));

  ndp_fifo #(
      .WIDTH(AW_W),
      .DEPTH(SLICE)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flow.awvalid && flow.awready),
      .in_ready (),
      .in_data  ({flow.awid, flow.awaddr, flow.awlen, flow.awsize, flow.awburst}),
      .out_valid(dram.awvalid),
      .out_ready(dram.awready),
      .out_data ({dram.awid, dram.awaddr, dram.awlen, dram.awsize, dram.awburst}),
      .count    (aw_count)
  );

  // WRITE DATA
  logic [SLICE_W-1:0] w_count;

  assign flow.wready = (w_count != SLICE_W'(SLICE));

  ndp_fifo #(
      .WIDTH(W_W),
      .DEPTH(SLICE)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flow.wvalid && flow.wready),
      .in_ready (),
      .in_data  ({flow.wdata, flow.wstrb, flow.wlast}),
      .out_valid(dram.wvalid),
      .out_ready(dram.wready),
      .out_data ({dram.wdata, dram.wstrb, dram.wlast}),
      .count    (w_count)
  );

  // WRITE RESPONSE
  logic [SLICE_W-1:0] b_count;

  assign dram.bready = rst_n && (b_count != SLICE_W'(SLICE));

  ndp_fifo #(
      .WIDTH(B_W),
      .DEPTH(SLICE)
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dram.bvalid && dram.bready),
      .in_ready (),
      .in_data  ({dram.bid, dram.bresp}),
      .out_valid(flow.bvalid),
      .out_ready(flow.bready),
      .out_data ({flow.bid, flow.bresp}),
      .count    (b_count)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // LOADER WRITE CHANNELS
  assign loader.awready = 1'b0;
  assign loader.wready  = 1'b0;
  assign loader.bvalid  = 1'b0;
  assign loader.bid     = '0;
  assign loader.bresp   = '0;

endmodule
