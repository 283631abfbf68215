// Register block rules: AXI4-Lite responses, loader bursts, table writes and scan halt.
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
    input logic [          12:0] issued,
    input logic [          12:0] received,
    input logic [          12:0] limit,
    input logic                  beat_valid,
    input logic                  beat_error,

    // LOAD RESULTS
    input logic load_busy,
    input logic load_error,
    input logic scan_halted,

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

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  localparam int STAGE_DEPTH = 1024;
  localparam int PAUSE_LEVEL = 640;
  localparam int PAGE_BEATS = 64;
  localparam int INT_LOAD_DONE = 0;
  localparam int INT_LOAD_ERROR = 3;

  logic load_failed;  // an error response seen by the load in progress

  always_ff @(posedge clk) begin
    if (!rst_n || !load_busy) begin
      load_failed <= 1'b0;
    end else if (beat_error) begin
      load_failed <= 1'b1;
    end
  end

  // AXI4-LITE RESPONSES
  // Attempts start only at edges that sample rst_n high. A simulator can
  // evaluate the reset edge after the testbench has released rst_n, and the
  // disable alone would then let that edge judge the first edge after reset.
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && bvalid && !bready |=> bvalid);

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && rvalid && !rready |=> rvalid && $stable(rdata));

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready);

  // LOADER BURSTS
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && arvalid && !dram_arready |=> arvalid && $stable(araddr) && $stable(arlen));

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    arvalid |-> 32'(araddr[11:6]) + 32'(arlen) < PAGE_BEATS);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    arvalid |-> araddr[5:0] == '0);

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    arvalid |-> arid == AXI_ID_LOADER);

  a_stage_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reserved <= 13'(STAGE_DEPTH));

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    stage_push |-> stage_count != 11'(STAGE_DEPTH));

  // ROWS ONLY WHILE PAUSED
  // Past values are read only from the second edge after reset, because the
  // first edge after a one-edge reset sees the values sampled at the reset edge.
  a_row_paused :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) && tab_wr_valid && (tab_wr_sel == TW_ROW) |-> pause_req && $past(paused));

  a_swap_paused :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) swap |-> pause_req && paused);

  // The pause starts with the staging level reached or the whole image in.
  a_pause_staged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) && $rose(pause_req) |->
        ($past(stage_count) >= 11'(PAUSE_LEVEL)) || ($past(received) == $past(limit)));

  // No pause follows an error response seen in or before the cycle that
  // would raise it.
  a_no_pause_after_error :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) && $rose(pause_req) |-> !$past(load_failed) && !$past(beat_error));

  // SCAN HALTED
  a_halt_edge :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && $changed(
      scan_halted
  ) |-> $fell(
      pause_req
  ));

  a_halt_set :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) && $fell(pause_req) && $past(beat_error) |-> scan_halted);

  a_halt_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) && $fell(pause_req) && $past(swap) |-> !scan_halted);

  a_halt_rise_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && $rose(
      scan_halted
  ) |-> $past(
      beat_error
  ));

  // LOAD END
  // Busy falls with every requested beat returned and no row left staged.
  a_busy_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) && $fell(load_busy) |->
        !arvalid && (received == issued) && !beat_valid && (stage_count == '0));

  a_end_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) && $fell(load_busy) |->
        (load_error ? int_status[INT_LOAD_ERROR] : int_status[INT_LOAD_DONE]));

  a_done_flag_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) && $rose(int_status[INT_LOAD_DONE]) |-> $fell(load_busy) && !load_error);

  a_error_flag_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) && $rose(int_status[INT_LOAD_ERROR]) |-> $fell(load_busy) && load_error);

  a_error_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) && $rose(load_error) |-> $fell(load_busy));

  // INTERRUPT LEVEL
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n |=> irq == $past(|(int_status & int_mask)));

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
    .issued      (u_loader.issued),
    .received    (u_loader.received),
    .limit       (u_loader.limit),
    .beat_valid  (u_loader.r_valid),
    .beat_error  (u_loader.beat_error),
    .load_busy   (load_busy),
    .load_error  (load_error),
    .scan_halted (scan_halted),
    .int_status  (int_status),
    .int_mask    (int_mask),
    .irq         (irq)
);
