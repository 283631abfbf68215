// Payload beat prefetch of one engine: walks the cell chain and buffers beats.
module ndp_scan_fetch
  import ndp_pkg::*;
#(
    parameter int BEATS = 4  // beat buffer depth, also the request credit
) (
    input logic clk,
    input logic rst_n,
    input logic flush,  // stop the walk; reads in flight still return

    // JOBS
    input  logic              job_valid,
    output logic              job_ready,
    input  logic              job_fetch,    // job has payload to read
    input  logic [CELL_W-1:0] job_handle,
    input  logic [ OFF_W-1:0] job_pay_off,
    input  logic [ LEN_W-1:0] job_pay_len,

    // PACKET BUFFER READS
    output logic              req_valid,
    input  logic              req_ready,
    output logic [CELL_W-1:0] req_cell,
    output logic [       1:0] req_beat,
    input  logic              rsp_valid,
    input  logic [DATA_W-1:0] rsp_data,
    input  logic [CELL_W-1:0] rsp_next,

    // BEATS TO THE SCANNER
    output logic              beat_valid,
    input  logic              beat_ready,
    output logic [DATA_W-1:0] beat_data,
    output logic [       5:0] beat_lo,     // first payload byte lane
    output logic [       5:0] beat_hi,     // last payload byte lane
    output logic              beat_last,   // last beat of the job

    output logic idle
);

  localparam int BEAT_W = 8;  // beat index within a frame
  localparam int CREDIT_W = $clog2(BEATS + 1);
  localparam int LANE_W = 6;
  localparam logic [OFF_W-LANE_W-1:0] CELL_BEATS = (OFF_W - LANE_W)'(BEATS_PER_CELL);
  localparam logic [CREDIT_W-1:0] CREDITS = CREDIT_W'(BEATS);

  typedef struct packed {
    logic              link_only;  // read for the cell link, data dropped
    logic              link_src;   // response carries the next cell
    logic [LANE_W-1:0] lo;
    logic [LANE_W-1:0] hi;
    logic              last;
  } meta_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [LANE_W-1:0] lo;
    logic [LANE_W-1:0] hi;
    logic              last;
  } beat_t;

  // WALK STATE
  logic                 busy;
  logic  [  CELL_W-1:0] walk_cell;
  logic                 cell_ok;
  logic                 cell_fresh;  // no request issued yet in this cell
  logic  [  BEAT_W-1:0] beat;
  logic  [  BEAT_W-1:0] first_beat;
  logic  [  BEAT_W-1:0] last_beat;
  logic  [  LANE_W-1:0] first_lane;
  logic  [  LANE_W-1:0] last_lane;
  logic  [  CELL_W-1:0] link_cell;
  logic                 link_ok;

  logic  [   LEN_W-1:0] job_end;
  logic                 issue;
  logic                 link_only;
  logic                 crossing;
  logic  [  BEAT_W-1:0] beat_next;
  meta_t                meta_in;
  meta_t                meta_out;
  /* verilator lint_off UNUSEDSIGNAL */  // FIFO status kept for the bound checker
  logic                 meta_valid;
  logic                 meta_in_ready;
  logic                 buf_in_ready;
  logic  [CREDIT_W-1:0] meta_count;
  logic  [CREDIT_W-1:0] buf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [CREDIT_W-1:0] inflight;
  logic                 beat_pop;
  logic                 link_drop;
  beat_t                buf_in;
  beat_t                buf_out;
  logic                 buf_push;

  // JOB INTAKE
  assign job_ready = !busy;
  assign job_end = LEN_W'(job_pay_off) + job_pay_len - LEN_W'(1'b1);

  // ISSUE
  assign issue = busy && !flush && cell_ok && (inflight < CREDITS) && (!req_valid || req_ready);
  assign link_only = beat < first_beat;
  assign crossing = link_only || (beat[1:0] == 2'd3);
  assign beat_next = link_only ? first_beat : beat + BEAT_W'(1'b1);

  assign meta_in.link_only = link_only;
  assign meta_in.link_src = cell_fresh && (beat[BEAT_W-1:2] != last_beat[BEAT_W-1:2]);
  assign meta_in.lo = (beat == first_beat) ? first_lane : '0;
  assign meta_in.hi = (beat == last_beat) ? last_lane : '1;
  assign meta_in.last = (beat == last_beat);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      cell_ok    <= 1'b0;
      cell_fresh <= 1'b0;
      link_ok    <= 1'b0;
    end else if (flush) begin
      busy       <= 1'b0;
      cell_ok    <= 1'b0;
      cell_fresh <= 1'b0;
      link_ok    <= 1'b0;
    end else begin
      if (!busy) begin
        if (job_valid && job_fetch) begin
          busy       <= 1'b1;
          cell_ok    <= 1'b1;
          cell_fresh <= 1'b1;
        end
      end else if (issue) begin
        if (meta_in.last) begin
          busy <= 1'b0;
        end else if (crossing) begin
          cell_ok    <= 1'b0;
          cell_fresh <= 1'b1;
        end else begin
          cell_fresh <= 1'b0;
        end
      end else if (!cell_ok && link_ok) begin
        cell_ok <= 1'b1;
      end

      if (rsp_valid && meta_out.link_src) begin
        link_ok <= 1'b1;
      end else if (busy && !issue && !cell_ok && link_ok) begin
        link_ok <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!busy) begin
      walk_cell <= job_handle;
      beat       <= (job_pay_off[OFF_W-1:LANE_W] >= CELL_BEATS) ? '0 :
                    BEAT_W'(job_pay_off[OFF_W-1:LANE_W]);
      first_beat <= BEAT_W'(job_pay_off[OFF_W-1:LANE_W]);
      last_beat <= job_end[LEN_W-1:LANE_W];
      first_lane <= job_pay_off[LANE_W-1:0];
      last_lane <= job_end[LANE_W-1:0];
    end else if (issue) begin
      beat <= beat_next;
    end else if (!cell_ok && link_ok) begin
      walk_cell <= link_cell;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid && meta_out.link_src) begin
      link_cell <= rsp_next;
    end
  end

  // REQUEST REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (issue) begin
      req_valid <= 1'b1;
    end else if (req_ready) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_cell <= walk_cell;
      req_beat <= beat[1:0];
    end
  end


  // OUTSTANDING READS
  // Responses return in request order and are paired with their requests here.
  ndp_fifo #(
      .WIDTH($bits(meta_t)),
      .DEPTH(BEATS)
  ) u_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (meta_in_ready),
      .in_data  (meta_in),
      .out_valid(meta_valid),
      .out_ready(rsp_valid),
      .out_data (meta_out),
      .count    (meta_count)
  );

  // BEAT BUFFER
  assign buf_push    = rsp_valid && !meta_out.link_only;
  assign buf_in.data = rsp_data;
  assign buf_in.lo   = meta_out.lo;
  assign buf_in.hi   = meta_out.hi;
  assign buf_in.last = meta_out.last;

  ndp_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEATS)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buf_push),
      .in_ready (buf_in_ready),
      .in_data  (buf_in),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (buf_out),
      .count    (buf_count)
  );


  assign beat_data = buf_out.data;
  assign beat_lo   = buf_out.lo;
  assign beat_hi   = buf_out.hi;
  assign beat_last = buf_out.last;

  // CREDITS
  // A credit covers a read from issue until its beat leaves the buffer, or
  // until the response of a link-only read.
  assign beat_pop  = beat_valid && beat_ready;
  assign link_drop = rsp_valid && meta_out.link_only;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + CREDIT_W'(issue) - CREDIT_W'(beat_pop) - CREDIT_W'(link_drop);
    end
  end

  assign idle = !busy && (inflight == '0);

endmodule
