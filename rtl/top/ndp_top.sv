// Inline TCP content-inspection engine, top level with flat ports.
module ndp_top
  import ndp_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // INGRESS STREAM
  input  logic                   s_axis_rx_tvalid,
  output logic                   s_axis_rx_tready,
  input  logic [DATA_W-1:0]      s_axis_rx_tdata,
  input  logic [KEEP_W-1:0]      s_axis_rx_tkeep,
  input  logic                   s_axis_rx_tlast,
  input  logic [3:0]             s_axis_rx_tuser,    // {port, MAC error}

  // EGRESS STREAM
  output logic                   m_axis_tx_tvalid,
  input  logic                   m_axis_tx_tready,
  output logic [DATA_W-1:0]      m_axis_tx_tdata,
  output logic [KEEP_W-1:0]      m_axis_tx_tkeep,
  output logic                   m_axis_tx_tlast,
  output logic [0:0]             m_axis_tx_tdest,    // 0 forward, 1 host
  output logic [7:0]             m_axis_tx_tuser,    // {port, reason}

  // ALERT STREAM
  output logic                   m_axis_alert_tvalid,
  input  logic                   m_axis_alert_tready,
  output logic [ALERT_W-1:0]     m_axis_alert_tdata,
  output logic [ALERT_W/8-1:0]   m_axis_alert_tkeep,
  output logic                   m_axis_alert_tlast,

  // CONTROL
  input  logic                   s_axil_awvalid,
  output logic                   s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [2:0]             s_axil_awprot,      // protection carries no meaning here
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                   s_axil_wvalid,
  output logic                   s_axil_wready,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
  input  logic [3:0]             s_axil_wstrb,
  output logic                   s_axil_bvalid,
  input  logic                   s_axil_bready,
  output logic [1:0]             s_axil_bresp,
  input  logic                   s_axil_arvalid,
  output logic                   s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [2:0]             s_axil_arprot,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                   s_axil_rvalid,
  input  logic                   s_axil_rready,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [1:0]             s_axil_rresp,

  // DRAM MASTER
  output logic                   m_axi_awvalid,
  input  logic                   m_axi_awready,
  output logic [AXI_ID_W-1:0]    m_axi_awid,
  output logic [AXI_ADDR_W-1:0]  m_axi_awaddr,
  output logic [7:0]             m_axi_awlen,
  output logic [2:0]             m_axi_awsize,
  output logic [1:0]             m_axi_awburst,
  output logic                   m_axi_wvalid,
  input  logic                   m_axi_wready,
  output logic [DATA_W-1:0]      m_axi_wdata,
  output logic [KEEP_W-1:0]      m_axi_wstrb,
  output logic                   m_axi_wlast,
  input  logic                   m_axi_bvalid,
  output logic                   m_axi_bready,
  input  logic [AXI_ID_W-1:0]    m_axi_bid,
  input  logic [1:0]             m_axi_bresp,
  output logic                   m_axi_arvalid,
  input  logic                   m_axi_arready,
  output logic [AXI_ID_W-1:0]    m_axi_arid,
  output logic [AXI_ADDR_W-1:0]  m_axi_araddr,
  output logic [7:0]             m_axi_arlen,
  output logic [2:0]             m_axi_arsize,
  output logic [1:0]             m_axi_arburst,
  input  logic                   m_axi_rvalid,
  output logic                   m_axi_rready,
  input  logic [AXI_ID_W-1:0]    m_axi_rid,
  input  logic [DATA_W-1:0]      m_axi_rdata,
  input  logic [1:0]             m_axi_rresp,
  input  logic                   m_axi_rlast,

  output logic                   irq
);

  // CONFIGURATION AND TIME
  cfg_t              cfg;
  logic [TIME_W-1:0] now;
  logic [63:0]       timestamp;
  logic              clear_start;
  logic              clear_busy;
  event_t            evt;

  // INTERFACES
  ndp_axis_if #(.DATA_W(DATA_W), .USER_W(4), .DEST_W(1)) rx_s (.clk(clk), .rst_n(rst_n));
  ndp_axis_if #(.DATA_W(DATA_W), .USER_W(8), .DEST_W(1)) tx_s (.clk(clk), .rst_n(rst_n));
  ndp_axis_if #(.DATA_W(ALERT_W), .USER_W(1), .DEST_W(1)) alert_s (.clk(clk), .rst_n(rst_n));
  ndp_axil_if                      axil (.clk(clk), .rst_n(rst_n));
  ndp_axi_if                       axi_flow (.clk(clk), .rst_n(rst_n));
  ndp_axi_if                       axi_loader (.clk(clk), .rst_n(rst_n));
  ndp_axi_if                       axi_dram (.clk(clk), .rst_n(rst_n));

  ndp_pbuf_wr_if                   pbuf_wr (.clk(clk), .rst_n(rst_n));
  ndp_pbuf_rd_if #(.TAG_W(ENGINE_W)) scan_rd (.clk(clk), .rst_n(rst_n));
  ndp_pbuf_rd_if #(.TAG_W(1))      egress_rd (.clk(clk), .rst_n(rst_n));
  ndp_pbuf_rd_if #(.TAG_W(1))      hdr_rd (.clk(clk), .rst_n(rst_n));
  ndp_ptab_if                      ptab (.clk(clk), .rst_n(rst_n));
  ndp_sctx_if                      sctx (.clk(clk), .rst_n(rst_n));
  ndp_eng_if                       eng (.clk(clk), .rst_n(rst_n));
  ndp_tab_if                       tab (.clk(clk), .rst_n(rst_n));

  ndp_hs_if #(.T(desc_t))             desc (.clk(clk), .rst_n(rst_n));
  ndp_hs_if #(.T(lookup_t))           lookup (.clk(clk), .rst_n(rst_n));
  ndp_hs_if #(.T(tcp_wr_t))           tcp_wr (.clk(clk), .rst_n(rst_n));
  ndp_hs_if #(.T(job_t))              job (.clk(clk), .rst_n(rst_n));
  ndp_hs_if #(.T(frame_cmd_t))        parse_cmd (.clk(clk), .rst_n(rst_n));
  ndp_hs_if #(.T(frame_cmd_t))        tcp_cmd (.clk(clk), .rst_n(rst_n));
  ndp_hs_if #(.T(verdict_t))          verdict (.clk(clk), .rst_n(rst_n));
  ndp_hs_if #(.T(pin_rel_t))          pin_rel (.clk(clk), .rst_n(rst_n));
  ndp_hs_if #(.T(reset_cmd_t))        reset_cmd (.clk(clk), .rst_n(rst_n));
  ndp_hs_if #(.T(logic [CELL_W-1:0])) free (.clk(clk), .rst_n(rst_n));
  ndp_hs_if #(.T(job_t))              reentry (.clk(clk), .rst_n(rst_n));
  ndp_hs_if #(.T(frame_cmd_t))        disp_cmd (.clk(clk), .rst_n(rst_n));

  // FLAT PORTS TO INTERFACES
  assign rx_s.tvalid         = s_axis_rx_tvalid;
  assign rx_s.tdata          = s_axis_rx_tdata;
  assign rx_s.tkeep          = s_axis_rx_tkeep;
  assign rx_s.tlast          = s_axis_rx_tlast;
  assign rx_s.tuser          = s_axis_rx_tuser;
  assign rx_s.tdest          = 1'b0;
  assign s_axis_rx_tready    = rx_s.tready;

  assign m_axis_tx_tvalid    = tx_s.tvalid;
  assign m_axis_tx_tdata     = tx_s.tdata;
  assign m_axis_tx_tkeep     = tx_s.tkeep;
  assign m_axis_tx_tlast     = tx_s.tlast;
  assign m_axis_tx_tdest     = tx_s.tdest;
  assign m_axis_tx_tuser     = tx_s.tuser;
  assign tx_s.tready         = m_axis_tx_tready;

  assign m_axis_alert_tvalid = alert_s.tvalid;
  assign m_axis_alert_tdata  = alert_s.tdata;
  assign m_axis_alert_tkeep  = alert_s.tkeep;
  assign m_axis_alert_tlast  = alert_s.tlast;
  assign alert_s.tready      = m_axis_alert_tready;

  assign axil.awvalid        = s_axil_awvalid;
  assign axil.awaddr         = s_axil_awaddr;
  assign axil.wvalid         = s_axil_wvalid;
  assign axil.wdata          = s_axil_wdata;
  assign axil.wstrb          = s_axil_wstrb;
  assign axil.bready         = s_axil_bready;
  assign axil.arvalid        = s_axil_arvalid;
  assign axil.araddr         = s_axil_araddr;
  assign axil.rready         = s_axil_rready;
  assign s_axil_awready      = axil.awready;
  assign s_axil_wready       = axil.wready;
  assign s_axil_bvalid       = axil.bvalid;
  assign s_axil_bresp        = axil.bresp;
  assign s_axil_arready      = axil.arready;
  assign s_axil_rvalid       = axil.rvalid;
  assign s_axil_rdata        = axil.rdata;
  assign s_axil_rresp        = axil.rresp;

  assign m_axi_awvalid       = axi_dram.awvalid;
  assign m_axi_awid          = axi_dram.awid;
  assign m_axi_awaddr        = axi_dram.awaddr;
  assign m_axi_awlen         = axi_dram.awlen;
  assign m_axi_awsize        = axi_dram.awsize;
  assign m_axi_awburst       = axi_dram.awburst;
  assign m_axi_wvalid        = axi_dram.wvalid;
  assign m_axi_wdata         = axi_dram.wdata;
  assign m_axi_wstrb         = axi_dram.wstrb;
  assign m_axi_wlast         = axi_dram.wlast;
  assign m_axi_bready        = axi_dram.bready;
  assign m_axi_arvalid       = axi_dram.arvalid;
  assign m_axi_arid          = axi_dram.arid;
  assign m_axi_araddr        = axi_dram.araddr;
  assign m_axi_arlen         = axi_dram.arlen;
  assign m_axi_arsize        = axi_dram.arsize;
  assign m_axi_arburst       = axi_dram.arburst;
  assign m_axi_rready        = axi_dram.rready;
  assign axi_dram.awready    = m_axi_awready;
  assign axi_dram.wready     = m_axi_wready;
  assign axi_dram.bvalid     = m_axi_bvalid;
  assign axi_dram.bid        = m_axi_bid;
  assign axi_dram.bresp      = m_axi_bresp;
  assign axi_dram.arready    = m_axi_arready;
  assign axi_dram.rvalid     = m_axi_rvalid;
  assign axi_dram.rid        = m_axi_rid;
  assign axi_dram.rdata      = m_axi_rdata;
  assign axi_dram.rresp      = m_axi_rresp;
  assign axi_dram.rlast      = m_axi_rlast;

  // UNITS
  logic              rx_frame_evt;
  logic              hit_evt;
  logic              miss_evt;
  logic              restart_evt;
  logic              tx_frame_evt;
  logic              tx_host_evt;
  logic              drop_evt;
  reason_e           drop_reason;
  logic              host_evt;
  reason_e           host_reason;
  logic              alert_evt;
  logic              alert_lost_evt;
  logic [CELL_W:0]   free_cells;
  logic              fill_valid;
  fill_t             fill;
  logic              ends_req_valid;
  logic              ends_req_ready;
  logic [ENTRY_W-1:0] ends_req_entry;
  logic              ends_rsp_valid;
  ends_rsp_t         ends_rsp;
  logic              open_valid;
  logic [ENTRY_W-1:0] open_entry;
  logic              table_error;
  logic              table_error_evt;
  logic              aged_evt;
  logic              sweep_free_valid;
  logic [ENTRY_W-1:0] sweep_free_entry;
  logic              held_evt;
  logic              rst_sent_evt;

  ndp_parse u_parse (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg         (cfg),
    .rx          (rx_s),
    .pbuf_wr     (pbuf_wr),
    .desc        (desc),
    .frame_cmd   (parse_cmd),
    .rx_frame_evt(rx_frame_evt)
  );

  ndp_pbuf u_pbuf (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr        (pbuf_wr),
    .scan_rd   (scan_rd),
    .egress_rd (egress_rd),
    .hdr_rd    (hdr_rd),
    .free      (free),
    .ptab      (ptab),
    .free_cells(free_cells)
  );

  ndp_flow u_flow (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .now        (now),
    .desc       (desc),
    .lookup     (lookup),
    .tcp_wr     (tcp_wr),
    .pin_rel    (pin_rel),
    .reset_cmd  (reset_cmd),
    .sctx       (sctx),
    .axi        (axi_flow),
    .clear_start(clear_start),
    .clear_busy (clear_busy),
    .fill_valid (fill_valid),
    .fill       (fill),
    .ends_req_valid(ends_req_valid),
    .ends_req_ready(ends_req_ready),
    .ends_req_entry(ends_req_entry),
    .ends_rsp_valid(ends_rsp_valid),
    .ends_rsp      (ends_rsp),
    .hit_evt    (hit_evt),
    .miss_evt   (miss_evt),
    .reentry    (reentry),
    .table_error(table_error),
    .table_error_evt(table_error_evt),
    .aged_evt   (aged_evt),
    .sweep_free_valid(sweep_free_valid),
    .sweep_free_entry(sweep_free_entry)
  );

  ndp_tcp u_tcp (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg      (cfg),
    .lookup   (lookup),
    .tcp_wr   (tcp_wr),
    .job      (job),
    .frame_cmd(tcp_cmd),
    .open_valid(open_valid),
    .open_entry(open_entry)
  );

  ndp_disp u_disp (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (cfg),
    .now             (now),
    .job             (job),
    .ptab            (ptab),
    .sctx            (sctx),
    .eng             (eng),
    .reentry         (reentry),
    .disp_cmd        (disp_cmd),
    .fill_valid      (fill_valid),
    .fill_entry      (fill.entry),
    .sweep_free_valid(sweep_free_valid),
    .sweep_free_entry(sweep_free_entry),
    .held_evt        (held_evt)
  );

  ndp_scan u_scan (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .eng        (eng),
    .pbuf_rd    (scan_rd),
    .verdict    (verdict),
    .tab        (tab),
    .restart_evt(restart_evt)
  );

  ndp_act u_act (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg           (cfg),
    .timestamp     (timestamp),
    .fill_valid    (fill_valid),
    .fill          (fill),
    .open_valid    (open_valid),
    .open_entry    (open_entry),
    .verdict       (verdict),
    .parse_cmd     (parse_cmd),
    .tcp_cmd       (tcp_cmd),
    .egress_rd     (egress_rd),
    .hdr_rd        (hdr_rd),
    .free          (free),
    .pin_rel       (pin_rel),
    .reset_cmd     (reset_cmd),
    .tx            (tx_s),
    .alert         (alert_s),
    .tx_frame_evt  (tx_frame_evt),
    .tx_host_evt   (tx_host_evt),
    .drop_evt      (drop_evt),
    .drop_reason   (drop_reason),
    .host_evt      (host_evt),
    .host_reason   (host_reason),
    .alert_evt     (alert_evt),
    .alert_lost_evt(alert_lost_evt),
    .disp_cmd      (disp_cmd),
    .rst_sent_evt  (rst_sent_evt),
    .ends_req_valid(ends_req_valid),
    .ends_req_ready(ends_req_ready),
    .ends_req_entry(ends_req_entry),
    .ends_rsp_valid(ends_rsp_valid),
    .ends_rsp      (ends_rsp)
  );

  ndp_regs u_regs (
    .clk        (clk),
    .rst_n      (rst_n),
    .axil       (axil),
    .cfg        (cfg),
    .now        (now),
    .timestamp  (timestamp),
    .axi        (axi_loader),
    .tab        (tab),
    .clear_start(clear_start),
    .clear_busy (clear_busy),
    .free_cells (free_cells),
    .evt        (evt),
    .table_error(table_error),
    .irq        (irq)
  );

  ndp_axi_arb u_axi_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .loader_first(tab.pause_req),
    .flow        (axi_flow),
    .loader      (axi_loader),
    .dram        (axi_dram)
  );

  // EVENTS
  always_comb begin
    evt             = '0;
    evt.rx_frame    = rx_frame_evt;
    evt.tx_frame    = tx_frame_evt;
    evt.tx_host     = tx_host_evt;
    evt.drop        = drop_evt;
    evt.drop_reason = drop_reason;
    evt.host        = host_evt;
    evt.host_reason = host_reason;
    evt.alert       = alert_evt;
    evt.alert_lost  = alert_lost_evt;
    evt.restart     = restart_evt;
    evt.miss        = miss_evt;
    evt.hit         = hit_evt;
    evt.table_error = table_error_evt;
    evt.held        = held_evt;
    evt.aged        = aged_evt;
    evt.rst_sent    = rst_sent_evt;
  end

endmodule
