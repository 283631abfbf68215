// TCP option walk over the 40 option bytes, four stages.
module ndp_parse_opt
  import ndp_parse_pkg::*;
(
    input  logic                      clk,
    input  logic [OPT_BYTES-1:0][7:0] in_opt,
    input  logic [OPT_POS_W-1:0]      in_len,
    output opt_t                      out_opt
);

  localparam int GROUPS = OPT_BYTES / 4;
  localparam int HALF = GROUPS / 2;
  localparam logic [OPT_POS_W-1:0] STOP = '1;  // walk ended

  localparam logic [7:0] KIND_END = 8'd0;
  localparam logic [7:0] KIND_NOP = 8'd1;
  localparam logic [7:0] KIND_MSS = 8'd2;
  localparam logic [7:0] KIND_WS = 8'd3;
  localparam logic [7:0] KIND_SACK_OK = 8'd4;
  localparam logic [7:0] KIND_TS = 8'd8;
  localparam logic [3:0] WSCALE_MAX = 4'd14;

  // The walk is cut into groups of four positions. Each group gets a table
  // giving, for every position the walk may land on inside it, the positions
  // it then visits in the group and where it lands after the group. The walk
  // itself is then one table lookup per group.
  typedef struct packed {
    logic [3:0][3:0]           visit;
    logic [3:0][OPT_POS_W-1:0] exit;
  } group_t;

  typedef struct packed {
    logic [OPT_BYTES-1:0] mss;
    logic [OPT_BYTES-1:0] ws;
    logic [OPT_BYTES-1:0] sack_ok;
    logic [OPT_BYTES-1:0] ts;
  } found_t;

  logic   [  OPT_BYTES-1:0][OPT_POS_W-1:0] next_pos;
  found_t                                  found;
  group_t [     GROUPS-1:0]                group;

  group_t [     GROUPS-1:0]                s1_group;
  found_t                                  s1_found;
  logic   [  OPT_BYTES-1:0][          7:0] s1_opt;

  logic   [  OPT_POS_W-1:0]                land_lo;
  logic   [OPT_BYTES/2-1:0]                reach_lo;
  group_t [       HALF-1:0]                s2_group;
  logic   [  OPT_POS_W-1:0]                s2_land;
  logic   [OPT_BYTES/2-1:0]                s2_reach;
  found_t                                  s2_found;
  logic   [  OPT_BYTES-1:0][          7:0] s2_opt;

  logic   [  OPT_POS_W-1:0]                land_hi;
  logic   [OPT_BYTES/2-1:0]                reach_hi;
  logic   [  OPT_BYTES-1:0]                s3_reach;
  found_t                                  s3_found;
  logic   [  OPT_BYTES-1:0][          7:0] s3_opt;

  logic   [  OPT_BYTES-1:0]                pick_mss;
  logic   [  OPT_BYTES-1:0]                pick_ws;
  logic   [  OPT_BYTES-1:0]                pick_ts;
  opt_t                                    opt;

  // NEXT OPTION FROM EACH POSITION
  always_comb begin
    for (int i = 0; i < OPT_BYTES; i++) begin
      logic [7:0] kind;
      logic [7:0] len;
      logic       in_list;
      logic       sized;
      logic [7:0] room;

      kind   = in_opt[i];
      len    = (i + 1 < OPT_BYTES) ? in_opt[(i+1)%OPT_BYTES] : 8'd0;
      in_list = OPT_POS_W'(i) < in_len;
      room   = 8'(in_len) - 8'(i);
      sized  = (OPT_POS_W'(i + 1) < in_len) && (len >= 8'd2) && (len <= room);

      if (!in_list || kind == KIND_END) begin
        next_pos[i] = STOP;
      end else if (kind == KIND_NOP) begin
        next_pos[i] = OPT_POS_W'(i + 1);
      end else if (sized) begin
        next_pos[i] = OPT_POS_W'(i) + len[OPT_POS_W-1:0];
      end else begin
        next_pos[i] = STOP;
      end

      found.mss[i]     = in_list && sized && kind == KIND_MSS && len == 8'd4;
      found.ws[i]      = in_list && sized && kind == KIND_WS && len == 8'd3;
      found.sack_ok[i] = in_list && sized && kind == KIND_SACK_OK && len == 8'd2;
      found.ts[i]      = in_list && sized && kind == KIND_TS && len == 8'd10;
    end
  end

  // GROUP TABLES
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int e = 3; e >= 0; e--) begin
        group[g].visit[e] = 4'(1 << e);
        group[g].exit[e]  = next_pos[4*g+e];
        for (int f = e + 1; f < 4; f++) begin
          if (next_pos[4*g+e] == OPT_POS_W'(4 * g + f)) begin
            group[g].visit[e] = group[g].visit[f] | 4'(1 << e);
            group[g].exit[e]  = group[g].exit[f];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    s1_group <= group;
    s1_found <= found;
    s1_opt   <= in_opt;
  end

  // WALK, FIRST HALF
  always_comb begin
    land_lo = '0;
    for (int g = 0; g < HALF; g++) begin
      logic hit;
      hit              = land_lo[OPT_POS_W-1:2] == 4'(g);
      reach_lo[4*g+:4] = hit ? s1_group[g].visit[land_lo[1:0]] : 4'd0;
      land_lo          = hit ? s1_group[g].exit[land_lo[1:0]] : land_lo;
    end
  end

  always_ff @(posedge clk) begin
    s2_group <= s1_group[GROUPS-1:HALF];
    s2_land  <= land_lo;
    s2_reach <= reach_lo;
    s2_found <= s1_found;
    s2_opt   <= s1_opt;
  end

  // WALK, SECOND HALF
  always_comb begin
    land_hi = s2_land;
    for (int g = 0; g < HALF; g++) begin
      logic hit;
      hit              = land_hi[OPT_POS_W-1:2] == 4'(g + HALF);
      reach_hi[4*g+:4] = hit ? s2_group[g].visit[land_hi[1:0]] : 4'd0;
      land_hi          = hit ? s2_group[g].exit[land_hi[1:0]] : land_hi;
    end
  end

  always_ff @(posedge clk) begin
    s3_reach <= {reach_hi, s2_reach};
    s3_found <= s2_found;
    s3_opt   <= s2_opt;
  end

  // OPTION VALUES
  // A repeated option takes the value of its last copy, as a sequential walk
  // would.
  always_comb begin
    logic [OPT_BYTES-1:0] seen_mss;
    logic [OPT_BYTES-1:0] seen_ws;
    logic [OPT_BYTES-1:0] seen_ts;

    seen_mss = s3_reach & s3_found.mss;
    seen_ws  = s3_reach & s3_found.ws;
    seen_ts  = s3_reach & s3_found.ts;
    for (int i = 0; i < OPT_BYTES; i++) begin
      pick_mss[i] = seen_mss[i] && ((seen_mss >> (i + 1)) == '0);
      pick_ws[i]  = seen_ws[i] && ((seen_ws >> (i + 1)) == '0);
      pick_ts[i]  = seen_ts[i] && ((seen_ts >> (i + 1)) == '0);
    end

    opt              = '0;
    opt.mss_valid    = |seen_mss;
    opt.wscale_valid = |seen_ws;
    opt.sack_ok      = |(s3_reach & s3_found.sack_ok);
    opt.ts_valid     = |seen_ts;
    for (int i = 0; i + 4 <= OPT_BYTES; i++) begin
      if (pick_mss[i]) begin
        opt.mss |= {s3_opt[i+2], s3_opt[i+3]};
      end
    end
    for (int i = 0; i + 3 <= OPT_BYTES; i++) begin
      if (pick_ws[i]) begin
        opt.wscale |= (s3_opt[i+2] > 8'(WSCALE_MAX)) ? WSCALE_MAX : s3_opt[i+2][3:0];
      end
    end
    for (int i = 0; i + 10 <= OPT_BYTES; i++) begin
      if (pick_ts[i]) begin
        opt.ts_val |= {s3_opt[i+2], s3_opt[i+3], s3_opt[i+4], s3_opt[i+5]};
        opt.ts_ecr |= {s3_opt[i+6], s3_opt[i+7], s3_opt[i+8], s3_opt[i+9]};
      end
    end
  end

  always_ff @(posedge clk) begin
    out_opt <= opt;
  end

endmodule
