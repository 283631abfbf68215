// FIFO rules: no overflow or underflow, and a held head.
module ndp_common_chk #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // OCCUPANCY
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count <= COUNT_W'(DEPTH));

  a_full_push_pops :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    push && (count == COUNT_W'(DEPTH)) |-> pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |-> count != '0);

  // Checked only from the second edge after reset, because a reset released
  // at a clock edge leaves that edge's sampled values from reset.
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) |-> count == $past(count) + COUNT_W'($past(push)) - COUNT_W'($past(pop)));

  // HEAD HELD UNTIL TAKEN
  // The sampled rst_n keeps an attempt from starting at a reset edge, where
  // the disable can already see the testbench release rst_n.
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // SOURCE HOLDS ITS WORD
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_n && in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

endmodule

bind ndp_fifo ndp_common_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_common_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
