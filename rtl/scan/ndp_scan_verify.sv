// Retransmission rescan check of CRC and DFA state at each covered record end.
module ndp_scan_verify
  import ndp_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [  GEN_W-1:0] cfg_generation,
    input logic [STATE_W-1:0] cfg_start_state,

    // JOB DECISION
    input  logic                    decide,       // head job taken up by the engine
    input  logic                    active,       // it is a retransmission of an open direction
    // Only the record fields of the job are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                    job,          // held at the queue head until its verdict
    input  scan_dir_t               head_ctx,     // scan part the job starts from
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [STATE_W-1:0] start_state,
    output logic                    restarted,

    // RESCAN
    input  scan_dir_t               ctx,          // stable from the cycle after decide
    input  logic                    byte_step,
    input  logic      [       31:0] crc,
    input  logic      [STATE_W-1:0] dfa_state,
    output logic                    crc_restart,
    output logic                    pass
);

  // CHECKPOINT
  logic [STATE_W-1:0] first_state;
  logic               first_current;

  assign first_state = head_ctx.rec[job.rec_order[0]].start_state;
  // A record is a checkpoint of the current tables only while its own bit is
  // set and the direction itself has not yet restarted on a newer image.
  assign first_current = head_ctx.rec[job.rec_order[0]].cur_gen && (point_gen(
      head_ctx.point
  ) == cfg_generation);
  assign start_state = first_current ? first_state : cfg_start_state;
  assign restarted = !first_current;

  // JOB SHAPE
  // A record count outside 1..RECS or an empty covered record cannot be
  // verified, so the job fails from the start.
  logic malformed;

  always_comb begin
    malformed = (job.rec_count == '0) || (job.rec_count > (REC_W + 1)'(RECS));
    for (int k = 0; k < RECS; k++) begin
      if (((REC_W + 1)'(k) < job.rec_count) && (job.rec_lens[k] == '0)) begin
        malformed = 1'b1;
      end
    end
  end

  // EXPECTED VALUES AT THE NEXT BOUNDARY
  // Registered every cycle from the boundary count, so the value in use at a
  // compare is the one of the boundary just passed.
  logic [    REC_W:0] passed;  // record ends passed so far
  logic [  REC_W-1:0] here;
  logic [  REC_W-1:0] ahead;
  logic               last_rec;
  logic [       31:0] expect_crc;
  logic [STATE_W-1:0] expect_state;
  logic               expect_check;
  logic [       31:0] expect_crc_q;
  logic [STATE_W-1:0] expect_state_q;
  logic               expect_check_q;
  logic               ctx_current;

  // A rescan from a flagged restart follows another path than the one the
  // states were recorded on, so only its CRCs are compared.
  assign ctx_current = (point_gen(
      ctx.point
  ) == cfg_generation) && ctx.rec[job.rec_order[0]].cur_gen;

  assign here = passed[REC_W-1:0];
  assign ahead = here + REC_W'(1);
  assign last_rec = ((passed + (REC_W + 1)'(1)) == job.rec_count);

  always_comb begin
    expect_crc   = ctx.rec[job.rec_order[here]].crc;
    expect_state = '0;
    expect_check = 1'b0;
    if (!last_rec) begin
      expect_state = ctx.rec[job.rec_order[ahead]].start_state;
      expect_check = ctx.rec[job.rec_order[ahead]].cur_gen && ctx_current;
    end else if (job.rec_next) begin
      expect_state = ctx.rec[job.rec_next_slot].start_state;
      expect_check = ctx.rec[job.rec_next_slot].cur_gen && ctx_current;
    end else if (job.rec_at_n) begin
      expect_state = point_state(ctx.point);
      expect_check = !ctx.blocked && ctx_current;
    end
  end

  always_ff @(posedge clk) begin
    expect_crc_q   <= expect_crc;
    expect_state_q <= expect_state;
    expect_check_q <= expect_check;
  end

  // BOUNDARY TRACKING
  logic             running;
  logic             failed;
  logic             boundary;  // the previous byte ended a record
  logic [LEN_W-1:0] remain;  // bytes left in the current record
  logic             extra;
  logic             compare_fail;

  assign extra = running && byte_step && (passed >= job.rec_count);
  assign compare_fail = boundary &&
      ((crc != expect_crc_q) || (expect_check_q && (dfa_state != expect_state_q)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running  <= 1'b0;
      failed   <= 1'b0;
      boundary <= 1'b0;
      passed   <= '0;
      remain   <= '0;
    end else if (decide) begin
      running  <= active;
      failed   <= malformed;
      boundary <= 1'b0;
      passed   <= '0;
      remain   <= job.rec_lens[0];
    end else begin
      boundary <= 1'b0;
      if (compare_fail || extra) begin
        failed <= 1'b1;
      end
      if (running && byte_step && !extra) begin
        remain <= remain - LEN_W'(1);
        if (remain == LEN_W'(1)) begin
          boundary <= 1'b1;
          passed   <= passed + (REC_W + 1)'(1);
          remain   <= job.rec_lens[ahead];
        end
      end
    end
  end

  assign crc_restart = running && boundary;
  assign pass = running && !failed && !compare_fail && (passed == job.rec_count);

endmodule
