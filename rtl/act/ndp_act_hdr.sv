// Header reads for match alerts: addresses and ports of a buffered frame.
module ndp_act_hdr
  import ndp_pkg::*;
#(
    parameter int DEPTH      = 4,
    parameter int ADDR_BYTES = 32,  // IPv6 source and destination
    parameter int PORT_BYTES = 4,
    parameter int L2_BYTES   = 20   // MAC addresses and two VLAN tags
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 job_valid,
    output logic                                 job_ready,
    input  logic              [      CELL_W-1:0] job_handle,
    input  logic                                 job_is_v6,
    input  logic              [             7:0] job_l3_off,
    input  logic              [       OFF_W-1:0] job_l4_off,
           ndp_pbuf_rd_if.src                    rd,
    output logic                                 rec_valid,
    input  logic                                 rec_ready,
    output logic              [ADDR_BYTES*8-1:0] rec_addr,    // from l3_off + 8, first byte on top
    output logic              [PORT_BYTES*8-1:0] rec_ports,   // from l4_off, first byte on top
    output logic              [  L2_BYTES*8-1:0] rec_l2       // frame byte i at [8i+7:8i]
);

  localparam int POS_W = OFF_W + 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  // Byte positions relative to l3_off and l4_off
  localparam logic [POS_W:0] V6_FIRST = 8;
  localparam logic [POS_W:0] V6_LAST = 39;
  localparam logic [POS_W:0] V4_FIRST = 12;
  localparam logic [POS_W:0] V4_LAST = 19;
  localparam logic [POS_W:0] PORT_LAST = (POS_W + 1)'(PORT_BYTES - 1);
  localparam logic [POS_W:0] CELL_END = (POS_W + 1)'(CELL_BYTES);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam int RECORD_BITS = ADDR_BYTES * 8 + PORT_BYTES * 8 + L2_BYTES * 8;

  typedef struct packed {
    logic [CELL_W-1:0] handle;
    logic [1:0]        first;
    logic [1:0]        last;
  } issue_t;

  typedef struct packed {
    logic [1:0]       first;
    logic [POS_W-1:0] addr_pos;
    logic [POS_W-1:0] port_pos;
  } info_t;

  issue_t                        issue_in;
  info_t                         info_in;
  logic                          job_take;
  logic   [    COUNT_W-1:0]      outstanding;
  logic                          rec_take;

  logic                          issue_valid;
  issue_t                        issue_job;
  logic   [            1:0]      issue_count;
  logic   [            1:0]      issue_beat;
  logic                          issue_last;
  logic                          issue_take;

  info_t                         info_job;
  logic                          rsp_valid_q;
  logic   [     DATA_W-1:0]      rsp_data_q;
  logic                          rsp_last_q;
  logic   [            1:0]      fill_count;
  logic   [            2:0]      fill_beat;
  logic   [ ADDR_BYTES-1:0][7:0] addr_hold;
  logic   [ ADDR_BYTES-1:0][7:0] addr_next;
  logic   [ PORT_BYTES-1:0][7:0] port_hold;
  logic   [ PORT_BYTES-1:0][7:0] port_next;
  logic   [ L2_BYTES*8-1:0]      l2_hold;
  logic   [ L2_BYTES*8-1:0]      l2_next;
  logic   [RECORD_BITS-1:0]      rec_in;
  logic   [RECORD_BITS-1:0]      rec_out;

  // BEAT RANGE
  // Offsets past the parse window are clamped to the last beat of the cell.
  function automatic logic [1:0] beat_of(input logic [POS_W:0] pos);
    return (pos >= CELL_END) ? 2'd3 : pos[7:6];
  endfunction

  always_comb begin
    logic [POS_W:0] addr_first;
    logic [POS_W:0] addr_last;
    logic [POS_W:0] port_first;
    logic [POS_W:0] port_last;
    logic [1:0] first_beat;
    logic [1:0] last_beat;

    addr_first = (POS_W + 1)'(job_l3_off) + (job_is_v6 ? V6_FIRST : V4_FIRST);
    addr_last  = (POS_W + 1)'(job_l3_off) + (job_is_v6 ? V6_LAST : V4_LAST);
    port_first = (POS_W + 1)'(job_l4_off);
    port_last  = (POS_W + 1)'(job_l4_off) + PORT_LAST;
    first_beat = beat_of(addr_first);
    last_beat  = beat_of(port_last);
    if (beat_of(port_first) < first_beat) begin
      first_beat = beat_of(port_first);
    end
    if (beat_of(addr_last) > last_beat) begin
      last_beat = beat_of(addr_last);
    end

    issue_in         = '{handle: job_handle, first: first_beat, last: last_beat};
    info_in.first    = first_beat;
    info_in.addr_pos = POS_W'(job_l3_off) + POS_W'(V6_FIRST);
    info_in.port_pos = POS_W'(job_l4_off);
  end

  // CREDITS
  // A job is taken only when its record has a place, so responses never wait.
  assign job_ready = (outstanding != FULL);
  assign job_take  = job_valid && job_ready;
  assign rec_take  = rec_valid && rec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (job_take && !rec_take) begin
      outstanding <= outstanding + COUNT_W'(1'b1);
    end else if (rec_take && !job_take) begin
      outstanding <= outstanding - COUNT_W'(1'b1);
    end
  end

  // REQUESTS
  /* verilator lint_off PINCONNECTEMPTY */
  ndp_fifo #(
      .WIDTH($bits(issue_t)),
      .DEPTH(DEPTH)
  ) u_issue_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_take),
      .in_ready (),
      .in_data  (issue_in),
      .out_valid(issue_valid),
      .out_ready(issue_take && issue_last),
      .out_data (issue_job),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign issue_beat   = issue_job.first + issue_count;
  assign issue_last   = (issue_beat == issue_job.last);
  assign issue_take   = rd.req_valid && rd.req_ready;

  assign rd.req_valid = issue_valid;
  assign rd.req_cell  = issue_job.handle;
  assign rd.req_beat  = issue_beat;
  assign rd.req_tag   = issue_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_count <= '0;
    end else if (issue_take) begin
      issue_count <= issue_last ? 2'd0 : issue_count + 2'd1;
    end
  end

  // RESPONSES
  /* verilator lint_off PINCONNECTEMPTY */
  ndp_fifo #(
      .WIDTH($bits(info_t)),
      .DEPTH(DEPTH)
  ) u_info_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_take),
      .in_ready (),
      .in_data  (info_in),
      .out_valid(),
      .out_ready(rsp_valid_q && rsp_last_q),
      .out_data (info_job),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rd.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd.rsp_valid) begin
      rsp_data_q <= rd.rsp_data;
      rsp_last_q <= rd.rsp_tag;
    end
  end

  // BYTE CAPTURE
  // Each beat fills the bytes whose frame offset falls inside it.
  assign fill_beat = {1'b0, info_job.first + fill_count};

  always_comb begin
    logic [POS_W-1:0] pos;
    addr_next = addr_hold;
    port_next = port_hold;
    for (int i = 0; i < ADDR_BYTES; i++) begin
      pos = info_job.addr_pos + POS_W'(unsigned'(i));
      if (pos[POS_W-1:6] == (POS_W - 6)'(fill_beat)) begin
        addr_next[i] = rsp_data_q[8*pos[5:0]+:8];
      end
    end
    for (int j = 0; j < PORT_BYTES; j++) begin
      pos = info_job.port_pos + POS_W'(unsigned'(j));
      if (pos[POS_W-1:6] == (POS_W - 6)'(fill_beat)) begin
        port_next[j] = rsp_data_q[8*pos[5:0]+:8];
      end
    end
  end

  // The Ethernet header always sits in beat 0, which every job reads because
  // the IP addresses end within it.
  assign l2_next = (fill_beat == '0) ? rsp_data_q[L2_BYTES*8-1:0] : l2_hold;

  always_ff @(posedge clk) begin
    if (rsp_valid_q) begin
      addr_hold <= addr_next;
      port_hold <= port_next;
      l2_hold   <= l2_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_count <= '0;
    end else if (rsp_valid_q) begin
      fill_count <= rsp_last_q ? 2'd0 : fill_count + 2'd1;
    end
  end

  // RECORDS
  always_comb begin
    rec_in = '0;
    for (int i = 0; i < ADDR_BYTES; i++) begin
      rec_in[RECORD_BITS-8-8*i+:8] = addr_next[i];
    end
    for (int j = 0; j < PORT_BYTES; j++) begin
      rec_in[L2_BYTES*8+PORT_BYTES*8-8-8*j+:8] = port_next[j];
    end
    rec_in[L2_BYTES*8-1:0] = l2_next;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ndp_fifo #(
      .WIDTH(RECORD_BITS),
      .DEPTH(DEPTH)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_valid_q && rsp_last_q),
      .in_ready (),
      .in_data  (rec_in),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data (rec_out),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {rec_addr, rec_ports, rec_l2} = rec_out;

endmodule
