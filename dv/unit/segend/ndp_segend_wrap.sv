// Flat ports around the segment-end store of ndp_act for the unit testbench.
module ndp_segend_wrap
  import ndp_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,

  // FILLS
  input  logic               fill_valid,
  input  logic [ENTRY_W-1:0] fill_entry,
  input  logic [1:0]         fill_ends_valid,
  input  logic [31:0]        fill_end0,
  input  logic [31:0]        fill_end1,

  // UPDATES
  input  logic               upd_valid,
  output logic               upd_ready,
  input  logic [ENTRY_W-1:0] upd_entry,
  input  logic               upd_dir,
  input  logic [31:0]        upd_end,
  input  logic               upd_prior_valid,
  input  logic [31:0]        upd_prior_nxt,
  input  logic               upd_advance,
  input  logic               upd_fresh,
  input  logic               upd_read,
  output logic               ends_valid,
  output logic [1:0]         ends_flags,
  output logic [63:0]        ends_seq,

  // QUERIES
  input  logic               query_valid,
  output logic               query_ready,
  input  logic [ENTRY_W-1:0] query_entry,
  input  logic               query_open,
  output logic               query_rsp_valid,
  output logic               query_changed,
  output logic [1:0]         query_ends_valid,
  output logic [31:0]        query_end0,
  output logic [31:0]        query_end1
);
  fill_t     fill;
  ends_rsp_t query_rsp;

  always_comb begin
    fill                = '0;
    fill.entry          = fill_entry;
    fill.ends.valid     = fill_ends_valid;
    fill.ends.seq[0]    = fill_end0;
    fill.ends.seq[1]    = fill_end1;
  end

  assign query_changed    = query_rsp.changed;
  assign query_ends_valid = query_rsp.ends.valid;
  assign query_end0       = query_rsp.ends.seq[0];
  assign query_end1       = query_rsp.ends.seq[1];

  ndp_act_segend u_segend (
    .clk            (clk),
    .rst_n          (rst_n),
    .fill_valid     (fill_valid),
    .fill           (fill),
    .upd_valid      (upd_valid),
    .upd_ready      (upd_ready),
    .upd_entry      (upd_entry),
    .upd_dir        (upd_dir),
    .upd_end        (upd_end),
    .upd_prior_valid(upd_prior_valid),
    .upd_prior_nxt  (upd_prior_nxt),
    .upd_advance    (upd_advance),
    .upd_fresh      (upd_fresh),
    .upd_read       (upd_read),
    .ends_valid     (ends_valid),
    .ends_flags     (ends_flags),
    .ends_seq       (ends_seq),
    .query_valid    (query_valid),
    .query_ready    (query_ready),
    .query_entry    (query_entry),
    .query_open     (query_open),
    .query_rsp_valid(query_rsp_valid),
    .query_rsp      (query_rsp)
  );
endmodule
