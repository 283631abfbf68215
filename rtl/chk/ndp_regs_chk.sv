// Register block rules: AXI4-Lite responses, loader bursts and table writes.
module ndp_regs_chk
  import ndp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-LITE
    input logic        awready,
    input logic        wready,
    input logic        arready,
    input logic        bvalid,
    input logic        bready,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,

    // LOADER READS
    input logic                  arvalid,
    input logic                  dram_arready,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [          12:0] reserved,
    input logic                  stage_push,
    input logic [          10:0] stage_count,
    input logic [          12:0] received,
    input logic [          12:0] limit,

    // TABLE WRITES
    input logic     tab_wr_valid,
    input tab_sel_e tab_wr_sel,
    input logic     pause_req,
    input logic     paused,
    input logic     swap,

    // INTERRUPT
    input logic [4:0] int_status,
    input logic [4:0] int_mask,
    input logic       irq
);

  localparam int STAGE_DEPTH = 1024;
  localparam int PAUSE_LEVEL = 640;
  localparam int PAGE_BEATS = 64;

  // AXI4-LITE RESPONSES
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid);

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ));

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready);

  // LOADER BURSTS
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && !dram_arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> 32'(araddr[11:6]) + 32'(arlen) < PAGE_BEATS);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[5:0] == '0);

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arid == AXI_ID_LOADER);

  a_stage_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= 13'(STAGE_DEPTH));

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_push |-> stage_count != 11'(STAGE_DEPTH));

  // ROWS ONLY WHILE PAUSED
  a_row_paused :
  assert property (@(posedge clk) disable iff (!rst_n)
    tab_wr_valid && (tab_wr_sel == TW_ROW) |-> pause_req && $past(
      paused
  ));

  a_swap_paused :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> pause_req && paused);

  // The pause starts with the staging level reached or the whole image in.
  a_pause_staged :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pause_req
  ) |-> ($past(
      stage_count
  ) >= 11'(PAUSE_LEVEL)) || ($past(
      received
  ) == $past(
      limit
  )));

  // INTERRUPT LEVEL
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(|(int_status & int_mask)));

endmodule

bind ndp_regs ndp_regs_chk u_regs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .awready     (axil.awready),
    .wready      (axil.wready),
    .arready     (axil.arready),
    .bvalid      (axil.bvalid),
    .bready      (axil.bready),
    .rvalid      (axil.rvalid),
    .rready      (axil.rready),
    .rdata       (axil.rdata),
    .arvalid     (axi.arvalid),
    .dram_arready(axi.arready),
    .araddr      (axi.araddr),
    .arlen       (axi.arlen),
    .arid        (axi.arid),
    .reserved    (u_loader.reserved),
    .stage_push  (u_loader.stage_push),
    .stage_count (u_loader.stage_count),
    .tab_wr_valid(tab.wr_valid),
    .tab_wr_sel  (tab.wr_sel),
    .pause_req   (tab.pause_req),
    .paused      (tab.paused),
    .swap        (tab.swap),
    .received    (u_loader.received),
    .limit       (u_loader.limit),
    .int_status  (int_status),
    .int_mask    (int_mask),
    .irq         (irq)
);
