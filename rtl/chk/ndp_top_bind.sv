// Checkers bound into the top level: every internal and external channel.

// CHANNELS
bind ndp_top ndp_chk_hs #(
  .WIDTH($bits(ndp_pkg::desc_t))
) u_chk_desc (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(desc.valid),
  .ready(desc.ready),
  .data (desc.data)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH($bits(ndp_pkg::lookup_t))
) u_chk_lookup (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(lookup.valid),
  .ready(lookup.ready),
  .data (lookup.data)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH($bits(ndp_pkg::tcp_wr_t))
) u_chk_tcp_wr (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(tcp_wr.valid),
  .ready(tcp_wr.ready),
  .data (tcp_wr.data)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH($bits(ndp_pkg::job_t))
) u_chk_job (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(job.valid),
  .ready(job.ready),
  .data (job.data)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH($bits(ndp_pkg::frame_cmd_t))
) u_chk_parse_cmd (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(parse_cmd.valid),
  .ready(parse_cmd.ready),
  .data (parse_cmd.data)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH($bits(ndp_pkg::frame_cmd_t))
) u_chk_tcp_cmd (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(tcp_cmd.valid),
  .ready(tcp_cmd.ready),
  .data (tcp_cmd.data)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH($bits(ndp_pkg::verdict_t))
) u_chk_verdict (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(verdict.valid),
  .ready(verdict.ready),
  .data (verdict.data)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH($bits(ndp_pkg::pin_rel_t))
) u_chk_pin_rel (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(pin_rel.valid),
  .ready(pin_rel.ready),
  .data (pin_rel.data)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH($bits(ndp_pkg::reset_cmd_t))
) u_chk_reset_cmd (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(reset_cmd.valid),
  .ready(reset_cmd.ready),
  .data (reset_cmd.data)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH($bits(ndp_pkg::job_t))
) u_chk_reentry (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(reentry.valid),
  .ready(reentry.ready),
  .data (reentry.data)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH($bits(ndp_pkg::frame_cmd_t))
) u_chk_disp_cmd (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(disp_cmd.valid),
  .ready(disp_cmd.ready),
  .data (disp_cmd.data)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(ndp_pkg::CELL_W)
) u_chk_free (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(free.valid),
  .ready(free.ready),
  .data (free.data)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(1 + 7 + ndp_pkg::DATA_W)
) u_chk_pbuf_wr (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(pbuf_wr.valid),
  .ready(pbuf_wr.ready),
  .data ({pbuf_wr.last, pbuf_wr.bytes, pbuf_wr.data})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(ndp_pkg::ENGINE_W + 2 + ndp_pkg::CELL_W)
) u_chk_scan_rd (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(scan_rd.req_valid),
  .ready(scan_rd.req_ready),
  .data ({scan_rd.req_tag, scan_rd.req_beat, scan_rd.req_cell})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(1 + 2 + ndp_pkg::CELL_W)
) u_chk_egress_rd (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(egress_rd.req_valid),
  .ready(egress_rd.req_ready),
  .data ({egress_rd.req_tag, egress_rd.req_beat, egress_rd.req_cell})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(1 + 2 + ndp_pkg::CELL_W)
) u_chk_hdr_rd (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(hdr_rd.req_valid),
  .ready(hdr_rd.req_ready),
  .data ({hdr_rd.req_tag, hdr_rd.req_beat, hdr_rd.req_cell})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(2 * ndp_pkg::CELL_W + 2 + $bits(ndp_pkg::job_t))
) u_chk_ptab_wr (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(ptab.wr_valid),
  .ready(ptab.wr_ready),
  .data ({ptab.wr_handle, ptab.wr_job_en, ptab.wr_job, ptab.wr_next_en, ptab.wr_next})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(ndp_pkg::CELL_W)
) u_chk_ptab_rd (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(ptab.rd_valid),
  .ready(ptab.rd_ready),
  .data (ptab.rd_handle)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(ndp_pkg::ENTRY_W + 1)
) u_chk_sctx_ld (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(sctx.ld_valid),
  .ready(sctx.ld_ready),
  .data ({sctx.ld_entry, sctx.ld_dir})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(ndp_pkg::ENTRY_W + 1 + $bits(ndp_pkg::scan_dir_t))
) u_chk_sctx_st (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(sctx.st_valid),
  .ready(sctx.st_ready),
  .data ({sctx.st_entry, sctx.st_dir, sctx.st_data})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(ndp_pkg::DATA_W + ndp_pkg::KEEP_W + 5)
) u_chk_rx (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(s_axis_rx_tvalid),
  .ready(s_axis_rx_tready),
  .data ({s_axis_rx_tdata, s_axis_rx_tkeep, s_axis_rx_tlast, s_axis_rx_tuser})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(ndp_pkg::DATA_W + ndp_pkg::KEEP_W + 10)
) u_chk_tx (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(m_axis_tx_tvalid),
  .ready(m_axis_tx_tready),
  .data ({m_axis_tx_tdata, m_axis_tx_tkeep, m_axis_tx_tlast, m_axis_tx_tdest, m_axis_tx_tuser})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(ndp_pkg::ALERT_W + 1)
) u_chk_alert (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(m_axis_alert_tvalid),
  .ready(m_axis_alert_tready),
  .data ({m_axis_alert_tdata, m_axis_alert_tlast})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(ndp_pkg::AXI_ID_W + ndp_pkg::AXI_ADDR_W + 13)
) u_chk_aw (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(m_axi_awvalid),
  .ready(m_axi_awready),
  .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(ndp_pkg::DATA_W + ndp_pkg::KEEP_W + 1)
) u_chk_w (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(m_axi_wvalid),
  .ready(m_axi_wready),
  .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(ndp_pkg::AXI_ID_W + ndp_pkg::AXI_ADDR_W + 13)
) u_chk_ar (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(m_axi_arvalid),
  .ready(m_axi_arready),
  .data ({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst})
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(2)
) u_chk_axil_b (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(s_axil_bvalid),
  .ready(s_axil_bready),
  .data (s_axil_bresp)
);

bind ndp_top ndp_chk_hs #(
  .WIDTH(ndp_pkg::AXIL_DATA_W + 2)
) u_chk_axil_r (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(s_axil_rvalid),
  .ready(s_axil_rready),
  .data ({s_axil_rdata, s_axil_rresp})
);

// TOP-LEVEL RULES
bind ndp_top ndp_top_chk u_top_chk (.*);
