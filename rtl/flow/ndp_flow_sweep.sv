// Aging sweep pacing: one bucket visit every SWEEP_INTERVAL cycles, in bucket order.
module ndp_flow_sweep
  import ndp_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [      15:0] interval,     // 0 stops the sweep
    input logic [       4:0] bucket_log2,
    input logic              pause,        // disabled, table error or table clear
    input logic [TIME_W-1:0] now,

    // VISIT REQUEST TO THE SET PIPELINE
    output logic                valid,
    input  logic                ready,
    output logic [BUCKET_W-1:0] bucket,
    output logic                marking,   // the visit belongs to a marking pass

    // OUTCOME, two cycles after the request is taken
    input logic taken,   // the visit holds the bucket's MSHR
    input logic refused  // the bucket or the MSHRs are busy, ask again
);

  typedef enum logic [1:0] {
    S_WAIT,
    S_ASK,
    S_FLY
  } sweep_state_e;

  sweep_state_e                state_q;
  logic         [        15:0] wait_q;
  logic         [BUCKET_W-1:0] bucket_q;
  logic         [BUCKET_W-1:0] bucket_mask;
  logic         [BUCKET_W-1:0] bucket_next;
  logic                        pass_end;
  logic                        running_q;    // interval not 0, registered

  // MARKING PASSES
  logic                        marking_q;
  logic                        settle_q;     // the pass after a marking pass
  logic         [  TIME_W:0]   ticks_q;      // since the end of that pass, saturating
  logic         [TIME_W-1:0]   now_q;

  assign bucket_mask = ~({BUCKET_W{1'b1}} << bucket_log2);
  assign bucket_next = (bucket_q + BUCKET_W'(1)) & bucket_mask;
  assign valid       = state_q == S_ASK && !pause && running_q;
  assign bucket      = bucket_q & bucket_mask;
  assign marking     = marking_q;
  assign pass_end    = state_q == S_FLY && taken && bucket_next == '0;

  // The interval and the enable reach the request through registers, so that
  // no configuration input has a path to another unit's ready.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= interval != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= S_WAIT;
      wait_q   <= '0;
      bucket_q <= '0;
    end else begin
      case (state_q)
        S_WAIT: begin
          if (interval == '0) begin
            wait_q <= '0;
          end else if (wait_q >= interval - 16'd1) begin
            state_q <= S_ASK;
            wait_q  <= '0;
          end else begin
            wait_q <= wait_q + 16'd1;
          end
        end
        S_ASK: begin
          if (valid && ready) begin
            state_q <= S_FLY;
          end
        end
        S_FLY: begin
          // The interval counts from the cycle the visit took its MSHR.
          if (taken) begin
            state_q  <= interval <= 16'd1 ? S_ASK : S_WAIT;
            wait_q   <= 16'd1;
            bucket_q <= bucket_next;
          end else if (refused) begin
            state_q <= S_ASK;
          end
        end
        default: begin
          state_q <= S_WAIT;
        end
      endcase
    end
  end

  // A mark is only trusted once every visit of its pass has ended, so the
  // tick count starts after one more full pass. The visit of a bucket in
  // that pass takes the MSHR that the marking visit of the bucket held.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marking_q <= 1'b1;
      settle_q  <= 1'b0;
      ticks_q   <= '0;
      now_q     <= now;
    end else begin
      now_q <= now;
      if (!marking_q && !settle_q && !ticks_q[TIME_W] && now != now_q) begin
        ticks_q <= ticks_q + (TIME_W + 1)'(1);
      end
      if (pass_end) begin
        if (marking_q) begin
          marking_q <= 1'b0;
          settle_q  <= 1'b1;
        end else if (settle_q) begin
          settle_q <= 1'b0;
          ticks_q  <= '0;
        end else if (ticks_q[TIME_W]) begin
          marking_q <= 1'b1;
          ticks_q   <= '0;
        end
      end
    end
  end

endmodule
