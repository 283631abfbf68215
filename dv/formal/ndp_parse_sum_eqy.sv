// Checksum adder trees at the sizes the parser builds, for the equivalence check.
module ndp_parse_sum_eqy (
    input logic clk,

    // IP HEADER, u_ip_hdr_sum
    input  logic [14:0][23:0] ip_hdr_word,
    output logic [23:0]       ip_hdr_sum,

    // ADDRESSES, u_addr_sum
    input  logic [7:0][23:0] addr_word,
    output logic [23:0]      addr_sum,

    // REGION, u_region_sum
    input  logic [60:0][23:0] region_word,
    output logic [23:0]       region_sum,

    // FIX WORDS, u_fix_sum and u_home_sum
    input  logic [15:0][23:0] fix_word,
    output logic [23:0]       fix_sum,

    // TAIL, u_tail_sum
    input  logic [31:0][28:0] tail_word,
    output logic [28:0]       tail_sum
);

  // The sizes are written out because the frontend of the mutated side
  // cannot read the packages. They are SUM_W, TAIL_SUM_W, REL_BLOCKS and
  // KEEP_W / 2 of the parser packages and the block counts of ndp_parse_hdr.
  ndp_parse_sum #(
      .N               (15),
      .W               (24),
      .LEVELS_PER_STAGE(2)
  ) u_ip_hdr_sum (
      .clk    (clk),
      .in_word(ip_hdr_word),
      .out_sum(ip_hdr_sum)
  );

  ndp_parse_sum #(
      .N               (8),
      .W               (24),
      .LEVELS_PER_STAGE(2)
  ) u_addr_sum (
      .clk    (clk),
      .in_word(addr_word),
      .out_sum(addr_sum)
  );

  ndp_parse_sum #(
      .N               (61),
      .W               (24),
      .LEVELS_PER_STAGE(2)
  ) u_region_sum (
      .clk    (clk),
      .in_word(region_word),
      .out_sum(region_sum)
  );

  ndp_parse_sum #(
      .N               (16),
      .W               (24),
      .LEVELS_PER_STAGE(2)
  ) u_fix_sum (
      .clk    (clk),
      .in_word(fix_word),
      .out_sum(fix_sum)
  );

  ndp_parse_sum #(
      .N               (32),
      .W               (29),
      .LEVELS_PER_STAGE(2)
  ) u_tail_sum (
      .clk    (clk),
      .in_word(tail_word),
      .out_sum(tail_sum)
  );

endmodule
