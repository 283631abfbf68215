// DRAM read channel of the MSHR file: address, response decode, filled records and ends.
module ndp_flow_read
  import ndp_pkg::*;
  import ndp_flow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // READ REQUESTS
    input  logic [     MSHRS-1:0] ar_req,
    output logic                  ar_load,
    output logic [     MSHRS-1:0] ar_grant,
    input  logic [AXI_ADDR_W-1:0] ar_addr,  // of the granted MSHR
    input  logic                  ar_single,  // one beat of the end table

    // MSHRS WAITING FOR DATA
    input logic [     MSHRS-1:0] reading_bucket,
    input logic [     MSHRS-1:0] reading_record,
    input logic [     MSHRS-1:0] reading_ends,
    input logic [REST_KEY_W-1:0] key_rest       [MSHRS],
    input logic [           2:0] end_lane       [MSHRS],  // the flow's ends in the table beat

    // BUCKET COPY
    output logic                copy_we,
    output logic                copy_beat,
    output logic [MSHR_W-1:0]   copy_idx,
    output logic [DATA_W-1:0]   copy_wdata,

    // DECODED LAST BEAT
    output logic              done_valid,
    output logic [MSHR_W-1:0] done_idx,
    output logic              done_error,
    output logic              done_match,   // the record holds the looked-up key
    output logic              done_table,   // and keeps an end in the end table
    output logic              read_error,

    // FILLED RECORDS
    input  logic                rec_re,
    input  logic [  MSHR_W-1:0] rec_ridx,
    output logic [RECORD_W-1:0] rec_rdata,
    output logic [1:0][31:0]    rec_ends,

    // DRAM READS
    output logic                  arvalid,
    input  logic                  arready,
    output logic [  AXI_ID_W-1:0] arid,
    output logic [AXI_ADDR_W-1:0] araddr,
    output logic [           7:0] arlen,
    output logic [           2:0] arsize,
    output logic [           1:0] arburst,
    input  logic                  rvalid,
    input  logic [  AXI_ID_W-1:0] rid,
    input  logic [    DATA_W-1:0] rdata,
    input  logic                  rerror,   // SLVERR or DECERR
    input  logic                  rlast,
    output logic                  rready
);

  localparam int REST_LSB = $bits(scan_ctx_t) + $bits(tcp_ctx_t);
  localparam int CODE_LSB = REST_LSB + REST_KEY_W;

  logic [     MSHRS-1:0] ar_mask;
  logic [    MSHR_W-1:0] ar_idx;
  logic [     MSHRS-1:0] ar_after;
  logic                  resp_valid_q;
  logic [    MSHR_W-1:0] resp_idx_q;
  logic                  resp_last_q;
  logic                  resp_error_q;
  logic [    DATA_W-1:0] resp_data_q;
  logic                  resp_record;
  logic                  resp_burst_error;
  logic                  resp_rest_match;
  logic [REST_KEY_W-1:0] resp_rest;
  logic [           2:0] resp_lane_q;    // the flow's ends in the beat, taken with it
  logic [1:0][END_CODE_W-1:0] resp_codes;
  logic [     MSHRS-1:0] resp_sel_q;     // one-hot copy of the index
  logic [     MSHRS-1:0] rerr_q;
  logic [     MSHRS-1:0] ends_we;
  logic [          63:0] ends_q         [MSHRS];

  // READ ADDRESS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_mask <= '1;
    end else if (ar_load) begin
      ar_mask <= ar_after;
    end
  end

  assign {ar_after, ar_grant} = rr_pick(ar_req, ar_mask);
  assign ar_idx   = MSHR_W'(onehot_index(64'(ar_grant)));
  assign ar_load = |ar_req && (!arvalid || arready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else if (!arvalid || arready) begin
      arvalid <= |ar_req;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      arid   <= {1'b0, (AXI_ID_W - 1)'(ar_idx)};
      araddr <= ar_addr;
      arlen  <= ar_single ? 8'd0 : 8'd1;
    end
  end

  assign arsize  = 3'd6;
  assign arburst = 2'b01;

  // READ RESPONSE
  // Read IDs carry the MSHR index in their low bits, and the rest is fixed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_ID_W-1:0] unused_rid;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_rid = rid;

  // The response is registered, then decoded against the state of the
  // registered MSHR index, and only the decoded last beat updates the MSHR.
  // Bucket and record bursts are two beats, so rlast tells the beat. The
  // enables and the key select take a one-hot copy of the index, because the
  // index itself fans out to every RAM address.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
      done_valid   <= 1'b0;
    end else begin
      resp_valid_q <= rvalid && rready;
      done_valid   <= resp_valid_q && resp_last_q;
    end
  end

  always_ff @(posedge clk) begin
    resp_idx_q   <= rid[MSHR_W-1:0];
    resp_sel_q   <= MSHRS'(1) << rid[MSHR_W-1:0];
    resp_lane_q  <= end_lane[rid[MSHR_W-1:0]];
    resp_last_q  <= rlast;
    resp_error_q <= rerror;
    resp_data_q  <= rdata;
    done_idx     <= resp_idx_q;
    done_error   <= resp_burst_error;
    done_match   <= resp_rest_match;
    done_table   <= table_end(resp_codes);
  end

  // error of a burst's first beat, kept until its last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rerr_q <= '0;
    end else if (resp_valid_q) begin
      rerr_q <= (rerr_q & ~resp_sel_q) | (resp_sel_q & {MSHRS{resp_error_q && !resp_last_q}});
    end
  end

  assign copy_we          = resp_valid_q && |(reading_bucket & resp_sel_q);
  assign copy_beat        = resp_last_q;
  assign copy_idx         = resp_idx_q;
  assign copy_wdata       = resp_data_q;
  assign resp_record      = resp_valid_q && |(reading_record & resp_sel_q);
  assign resp_burst_error = resp_error_q || |(rerr_q & resp_sel_q);
  assign resp_rest_match  = resp_data_q[REST_LSB-DATA_W+:REST_KEY_W] == resp_rest;
  assign resp_codes       = resp_data_q[CODE_LSB-DATA_W+:2*END_CODE_W];
  assign read_error       = done_valid && done_error;

  always_comb begin
    resp_rest = '0;
    for (int m = 0; m < MSHRS; m++) begin
      resp_rest |= key_rest[m] & {REST_KEY_W{resp_sel_q[m]}};
    end
  end

  always_ff @(posedge clk) begin
    rready <= rst_n;
  end

  // FILLED RECORDS
  ndp_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(MSHRS)
  ) u_rec0_ram (
      .clk  (clk),
      .we   (resp_record && !resp_last_q),
      .waddr(resp_idx_q),
      .wdata(resp_data_q),
      .re   (rec_re),
      .raddr(rec_ridx),
      .rdata(rec_rdata[DATA_W-1:0])
  );

  ndp_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(MSHRS)
  ) u_rec1_ram (
      .clk  (clk),
      .we   (resp_record && resp_last_q),
      .waddr(resp_idx_q),
      .wdata(resp_data_q),
      .re   (rec_re),
      .raddr(rec_ridx),
      .rdata(rec_rdata[RECORD_W-1:DATA_W])
  );

  // END TABLE WORDS
  // One word per MSHR in registers, each written by its own bit of the
  // one-hot index, because a decode of resp_idx_q into 32 enables of 64 bits
  // each missed the clock. A read of the word being written returns the old
  // word, as the RAM wrappers do.
  for (genvar m = 0; m < MSHRS; m++) begin : g_ends
    assign ends_we[m] = resp_valid_q && resp_sel_q[m] && reading_ends[m];

    always_ff @(posedge clk) begin
      if (ends_we[m]) begin
        ends_q[m] <= resp_data_q[64*resp_lane_q+:64];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rec_re) begin
      rec_ends <= ends_q[rec_ridx];
    end
  end

endmodule
