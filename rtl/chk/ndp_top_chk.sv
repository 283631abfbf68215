// Top-level rules: nothing is taken in reset, buffer cells are conserved.
module ndp_top_chk
  import ndp_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
  input logic            s_axis_rx_tready,
  input logic            s_axil_awready,
  input logic            s_axil_wready,
  input logic            s_axil_arready,
  input logic            m_axis_tx_tvalid,
  input logic            m_axis_alert_tvalid,
  input logic            m_axi_awvalid,
  input logic            m_axi_wvalid,
  input logic            m_axi_arvalid,
  input logic            m_axi_bready,
  input logic            m_axi_rready,
  input logic [CELL_W:0] free_cells
);

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  // NOTHING TAKEN OR OFFERED IN RESET
  // Synchronous reset clears the flops at the first edge with rst_n low, so
  // the rule holds from the second cycle of reset on. A sequence of two
  // sampled edges is used, because $past has no sample before the first edge
  // and would read the simulator's initial value.
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !s_axis_rx_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready
               && !m_axis_tx_tvalid && !m_axis_alert_tvalid && !m_axi_awvalid && !m_axi_wvalid
               && !m_axi_arvalid && !m_axi_bready && !m_axi_rready);

  // CELLS
  a_free_cells_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    free_cells <= (CELL_W + 1)'(CELLS));

endmodule
