// Ingress parser: buffers every frame and classes it for the flow lookup.
module ndp_parse
  import ndp_pkg::*;
  import ndp_parse_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    // only the enable and the TTL floor are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           ndp_axis_if.dst    rx,
           ndp_pbuf_wr_if.src pbuf_wr,
           ndp_hs_if.src      desc,
           ndp_hs_if.src      frame_cmd,
    output logic              rx_frame_evt
);

  localparam int RESULT_DEPTH = 16;
  localparam int CREDIT_W = $clog2(RESULT_DEPTH + 1);
  localparam int TAIL_WORDS = KEEP_W / 2;
  localparam int TAIL_STAGES = sum_stages(TAIL_WORDS, 2);

  // Cycle numbers count from the cycle the last beat of a frame is taken.
  localparam int MERGE_CYCLE = 1 + HDR_LATENCY;
  localparam int SIDE_CYCLE = 2;
  localparam int TAIL_CYCLE = 3 + TAIL_STAGES;
  localparam int SIDE_DELAY = MERGE_CYCLE - SIDE_CYCLE + 1;
  localparam int TAIL_DELAY = MERGE_CYCLE - TAIL_CYCLE + 1;

  typedef struct packed {
    logic [FRAME_LEN_W-1:0]   frame_len;
    logic                     mac_err;
    logic [PORT_W-1:0]        port;
    logic [CELL_W-1:0]        handle;
    logic [LEN_W-1:0]         stored_len;
    logic [FRAME_CELLS_W-1:0] cells;
  } side_t;

  // ---------------------------------------------------------------------
  // INGRESS ENABLE AND SKID
  // ---------------------------------------------------------------------
  logic  rx_open;
  logic  rx_in_frame;
  logic  rx_in_frame_next;
  logic  rx_take;
  beat_t rx_beat;

  logic  head_valid;
  beat_t head;
  logic  spare_valid;
  beat_t spare;
  logic  take;

  // the ingress stream carries no destination
  /* verilator lint_off UNUSEDSIGNAL */
  logic  rx_tdest_unused;
  assign rx_tdest_unused = ^rx.tdest;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rx_beat.data = rx.tdata;
  assign rx_beat.keep = rx.tkeep;
  assign rx_beat.last = rx.tlast;
  assign rx_beat.user = rx.tuser;

  // The ingress port takes nothing while reset is asserted, even before its
  // first clock edge. The valids to other units clear at that edge.
  assign rx.tready = rst_n && rx_open && !spare_valid;
  assign rx_take = rx.tvalid && rx.tready;
  assign rx_in_frame_next = rx_take ? !rx.tlast : rx_in_frame;

  // enable is looked at only between frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_open     <= 1'b0;
      rx_in_frame <= 1'b0;
    end else begin
      rx_in_frame <= rx_in_frame_next;
      if (!rx_in_frame_next) begin
        rx_open <= cfg.enable;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else if (!head_valid || take) begin
      head_valid  <= spare_valid || rx_take;
      spare_valid <= 1'b0;
    end else if (rx_take) begin
      spare_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!head_valid || take) begin
      head <= spare_valid ? spare : rx_beat;
    end else if (rx_take) begin
      spare <= rx_beat;
    end
  end

  // ---------------------------------------------------------------------
  // PACKET BUFFER WRITE
  // ---------------------------------------------------------------------
  logic [BEAT_IDX_W-1:0] beat_idx;
  logic                  discard;  // frame past 9,216 bytes, beats dropped
  logic                  first_beat;
  logic                  cut_beat;
  logic [   BYTES_W-1:0] head_bytes;
  logic                  buf_last;
  logic [  CREDIT_W-1:0] credits_used;
  logic                  credit_ok;
  logic [           1:0] results_taken;
  logic [    PORT_W-1:0] frame_port;

  assign first_beat = beat_idx == '0;
  assign cut_beat = beat_idx == BEAT_IDX_W'(MAX_BEATS - 1);
  assign head_bytes = BYTES_W'($countones(head.keep));
  assign buf_last = head.last || cut_beat;
  assign credit_ok = credits_used < CREDIT_W'(RESULT_DEPTH);

  assign pbuf_wr.valid = head_valid && !discard && credit_ok;
  assign pbuf_wr.data = head.data;
  assign pbuf_wr.last = buf_last;
  assign pbuf_wr.bytes = head_bytes;

  assign take = rst_n && head_valid && (discard || (pbuf_wr.ready && credit_ok));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_idx <= '0;
      discard  <= 1'b0;
    end else if (take) begin
      if (head.last) begin
        beat_idx <= '0;
        discard  <= 1'b0;
      end else begin
        if (beat_idx != '1) begin
          beat_idx <= beat_idx + BEAT_IDX_W'(1);
        end
        if (cut_beat) begin
          discard <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && first_beat) begin
      frame_port <= head.user[PORT_W:1];
    end
  end

  // RESULT CREDITS
  // A frame holds a credit from its last buffered beat until its record
  // leaves, so both result FIFOs always have room for every frame in flight.
  assign results_taken = 2'(desc.valid && desc.ready) + 2'(frame_cmd.valid && frame_cmd.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_used <= '0;
    end else begin
      credits_used <= credits_used + CREDIT_W'(take && !discard && buf_last) -
                      CREDIT_W'(results_taken);
    end
  end

  // FRAME EVENT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_frame_evt <= 1'b0;
    end else begin
      rx_frame_evt <= take && head.last;
    end
  end

  // ---------------------------------------------------------------------
  // HEADER WINDOW
  // ---------------------------------------------------------------------
  logic [WIN_BEATS-1:0][DATA_W-1:0] win;
  logic [WIN_BEATS-1:0][DATA_W-1:0] win_next;
  logic                             d1_valid;
  logic [WIN_BEATS-1:0][DATA_W-1:0] d1_win;
  logic                             hdr_valid;
  hdr_t                             hdr;

  always_comb begin
    for (int k = 0; k < WIN_BEATS; k++) begin
      win_next[k] = (take && beat_idx == BEAT_IDX_W'(k)) ? head.data : win[k];
    end
  end

  always_ff @(posedge clk) begin
    win <= win_next;
    if (take && head.last) begin
      d1_win <= win_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
    end else begin
      d1_valid <= take && head.last;
    end
  end

  ndp_parse_hdr u_hdr (
      .clk      (clk),
      .rst_n    (rst_n),
      .ttl_floor(cfg.ttl_floor),
      .in_valid (d1_valid),
      .in_win   (d1_win),
      .out_valid(hdr_valid),
      .out_hdr  (hdr)
  );

  // ---------------------------------------------------------------------
  // FRAME END
  // ---------------------------------------------------------------------
  logic                      p1_valid;
  logic  [  FRAME_LEN_W-1:0] p1_frame_len;
  logic                      p1_mac_err;
  logic                      p1_cut;
  logic  [       PORT_W-1:0] p1_port;
  logic  [       CELL_W-1:0] done_handle;
  logic  [        LEN_W-1:0] done_len;
  logic  [FRAME_CELLS_W-1:0] done_cells;
  // the last bit is checked against the decoder by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [   SIDE_DELAY-1:0] side_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  side_t [   SIDE_DELAY-1:0] side;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= take && head.last;
    end
  end

  always_ff @(posedge clk) begin
    if (take && head.last) begin
      p1_frame_len <= FRAME_LEN_W'({beat_idx, 6'd0}) + FRAME_LEN_W'(head_bytes);
      p1_mac_err   <= head.user[0] || discard;
      p1_cut       <= discard;
      p1_port      <= first_beat ? head.user[PORT_W:1] : frame_port;
    end
  end

  // The buffer reports a frame the cycle after its last beat. A frame cut at
  // 9,216 bytes was reported earlier, so its report is held until its end.
  always_ff @(posedge clk) begin
    if (pbuf_wr.done) begin
      done_handle <= pbuf_wr.done_handle;
      done_len    <= pbuf_wr.done_len;
      done_cells  <= pbuf_wr.done_cells;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_valid <= '0;
    end else begin
      side_valid <= {side_valid[SIDE_DELAY-2:0], p1_valid};
    end
  end

  always_ff @(posedge clk) begin
    side[0].frame_len <= p1_frame_len;
    side[0].mac_err   <= p1_mac_err;
    side[0].port      <= p1_port;
    if (p1_cut) begin
      side[0].handle     <= done_handle;
      side[0].stored_len <= done_len;
      side[0].cells      <= done_cells;
    end else begin
      side[0].handle     <= pbuf_wr.done_handle;
      side[0].stored_len <= pbuf_wr.done_len;
      side[0].cells      <= pbuf_wr.done_cells;
    end
    for (int k = 1; k < SIDE_DELAY; k++) begin
      side[k] <= side[k-1];
    end
  end

  // ---------------------------------------------------------------------
  // TCP SUM PAST THE WINDOW
  // ---------------------------------------------------------------------
  logic                                   s1_valid;
  logic [     DATA_W-1:0]                 s1_data;
  logic [ BEAT_IDX_W-1:0]                 s1_idx;

  logic [           15:0]                 beat0_ether0;
  logic [           15:0]                 beat0_ether1;
  logic [           15:0]                 beat0_ether2;
  logic [     KEEP_W-1:0][           7:0] s1_bytes;
  logic [           15:0]                 beat0_ethertype;
  logic [            5:0]                 beat0_l3_off;
  logic [   IP_END_W-1:0]                 beat0_ip_len;
  logic                                   e1_valid;
  logic [            4:0]                 e1_l3_off;
  logic [   IP_END_W-1:0]                 e1_ip_len;
  logic [   IP_END_W-1:0]                 ip_end;

  logic [   IP_END_W-1:0]                 beat_room;
  logic [ TAIL_WORDS-1:0][TAIL_SUM_W-1:0] tail_word;
  logic                                   t1_valid;
  logic                                   t1_first;
  logic [ TAIL_WORDS-1:0][TAIL_SUM_W-1:0] t1_word;
  logic [TAIL_STAGES-1:0]                 tree_valid;
  logic [TAIL_STAGES-1:0]                 tree_first;
  logic [ TAIL_SUM_W-1:0]                 beat_sum;
  logic [ TAIL_SUM_W-1:0]                 tail_acc;
  logic [ TAIL_SUM_W-1:0]                 tail_acc_next;
  logic [ TAIL_SUM_W-1:0]                 tail_delay      [TAIL_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    s1_data <= head.data;
    s1_idx  <= beat_idx;
  end

  // IP end from the first beat
  // Only beats past the window need it, and they come four cycles or more
  // after the first beat, so a second, small decode of beat 0 is enough.
  always_comb begin
    s1_bytes    = s1_data;
    beat0_ether0 = {s1_bytes[12], s1_bytes[13]};
    beat0_ether1 = {s1_bytes[16], s1_bytes[17]};
    beat0_ether2 = {s1_bytes[20], s1_bytes[21]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
    end else begin
      e1_valid <= s1_valid && s1_idx == '0;
    end
  end

  always_comb begin
    if (beat0_ether0 == TPID_CTAG || beat0_ether0 == TPID_STAG) begin
      if (beat0_ether1 == TPID_CTAG || beat0_ether1 == TPID_STAG) begin
        beat0_l3_off    = 6'd22;
        beat0_ethertype = beat0_ether2;
      end else begin
        beat0_l3_off    = 6'd18;
        beat0_ethertype = beat0_ether1;
      end
    end else begin
      beat0_l3_off    = 6'd14;
      beat0_ethertype = beat0_ether0;
    end
    if (beat0_ethertype == ETH_IPV6) begin
      beat0_ip_len = IP_END_W'(40) + IP_END_W'({s1_bytes[beat0_l3_off+4], s1_bytes[beat0_l3_off+5]});
    end else begin
      beat0_ip_len = IP_END_W'({s1_bytes[beat0_l3_off+2], s1_bytes[beat0_l3_off+3]});
    end
  end

  always_ff @(posedge clk) begin
    e1_l3_off <= beat0_l3_off[4:0];
    e1_ip_len <= beat0_ip_len;
  end

  always_ff @(posedge clk) begin
    if (e1_valid) begin
      ip_end <= IP_END_W'(e1_l3_off) + e1_ip_len;
    end
  end

  // mask at the IP end
  // Window beats are summed by the decoder, so they add zero here.
  always_comb begin
    logic [IP_END_W-1:0] base;
    base      = IP_END_W'({s1_idx, 6'd0});
    beat_room = (ip_end > base) ? ip_end - base : '0;
    for (int w = 0; w < TAIL_WORDS; w++) begin
      logic [7:0] high;
      logic [7:0] low;
      high         = (IP_END_W'(2 * w) < beat_room) ? s1_bytes[2*w] : 8'd0;
      low          = (IP_END_W'(2 * w + 1) < beat_room) ? s1_bytes[2*w+1] : 8'd0;
      tail_word[w] = (s1_idx >= BEAT_IDX_W'(WIN_BEATS)) ? TAIL_SUM_W'({high, low}) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t1_valid   <= 1'b0;
      tree_valid <= '0;
    end else begin
      t1_valid   <= s1_valid;
      tree_valid <= {tree_valid[TAIL_STAGES-2:0], t1_valid};
    end
  end

  always_ff @(posedge clk) begin
    t1_first   <= s1_idx == '0;
    t1_word    <= tail_word;
    tree_first <= {tree_first[TAIL_STAGES-2:0], t1_first};
  end

  ndp_parse_sum #(
      .N               (TAIL_WORDS),
      .W               (TAIL_SUM_W),
      .LEVELS_PER_STAGE(2)
  ) u_tail_sum (
      .clk    (clk),
      .in_word(t1_word),
      .out_sum(beat_sum)
  );

  assign tail_acc_next = (tree_first[TAIL_STAGES-1] ? '0 : tail_acc) + beat_sum;

  always_ff @(posedge clk) begin
    if (tree_valid[TAIL_STAGES-1]) begin
      tail_acc <= tail_acc_next;
    end
    tail_delay[0] <= tail_acc_next;
    for (int k = 1; k < TAIL_DELAY; k++) begin
      tail_delay[k] <= tail_delay[k-1];
    end
  end

  // ---------------------------------------------------------------------
  // CLASS AND RECORDS
  // ---------------------------------------------------------------------
  side_t                     merge_side;
  logic                      m1_valid;
  // the length and checksum fields are used in the cycle before
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t                      m1_hdr;
  side_t                     m1_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      m1_short;
  logic       [  CSUM_W-1:0] m1_sum;

  logic       [        16:0] csum_fold;
  logic       [        15:0] csum_total;
  reason_e                   reason;
  logic                      bypass;
  logic                      to_desc;
  desc_t                     desc_rec;
  frame_cmd_t                cmd_rec;

  logic                      desc_out_valid;
  logic                      cmd_out_valid;

  // FIFO status is only looked at by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      desc_in_ready;
  logic                      cmd_in_ready;
  logic       [CREDIT_W-1:0] desc_count;
  logic       [CREDIT_W-1:0] cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m1_valid <= 1'b0;
    end else begin
      m1_valid <= hdr_valid;
    end
  end

  assign merge_side = side[SIDE_DELAY-1];

  always_ff @(posedge clk) begin
    m1_hdr <= hdr;
    m1_side <= merge_side;
    m1_short <= hdr.short_fmt || FRAME_LEN_W'(hdr.need_end) > merge_side.frame_len ||
                (hdr.is_ip && hdr.ip_end > IP_END_W'(merge_side.frame_len));
    m1_sum <= CSUM_W'(hdr.tcp_sum) + CSUM_W'(tail_delay[TAIL_DELAY-1]);
  end

  always_comb begin
    csum_fold = 17'(m1_sum[15:0]) + 17'(m1_sum[CSUM_W-1:16]);
    csum_total = csum_fold[15:0] + 16'(csum_fold[16]);

    bypass = 1'b0;
    to_desc = 1'b0;
    if (m1_side.mac_err) begin
      reason = RSN_MAC_ERROR;
    end else if (m1_short) begin
      reason = RSN_SHORT;
    end else if (m1_hdr.non_ip) begin
      reason = RSN_NON_IP;
      bypass = 1'b1;
    end else if (m1_hdr.ip_csum_bad) begin
      reason = RSN_IP_CSUM;
    end else if (m1_hdr.deep) begin
      reason = RSN_DEEP_HDR;
    end else if (m1_hdr.fragment) begin
      reason = RSN_FRAGMENT;
    end else if (m1_hdr.non_tcp) begin
      reason = RSN_NON_TCP;
      bypass = 1'b1;
    end else if (m1_hdr.ttl_low) begin
      reason = RSN_TTL;
    end else if (csum_total != 16'hffff) begin
      reason = RSN_TCP_CSUM;
    end else begin
      reason  = RSN_NONE;
      to_desc = 1'b1;
    end
  end

  always_comb begin
    desc_rec                  = '0;
    desc_rec.handle           = m1_side.handle;
    desc_rec.frame_len        = m1_side.stored_len;
    desc_rec.cells            = m1_side.cells;
    desc_rec.port             = m1_side.port;
    desc_rec.is_v6            = m1_hdr.is_v6;
    desc_rec.key              = m1_hdr.key;
    desc_rec.dir              = m1_hdr.dir;
    desc_rec.l3_off           = m1_hdr.l3_off;
    desc_rec.src_off          = m1_hdr.src_off;
    desc_rec.dst_off          = m1_hdr.dst_off;
    desc_rec.l4_off           = m1_hdr.l4_off;
    desc_rec.pay_off          = m1_hdr.pay_off;
    desc_rec.pay_len          = m1_hdr.pay_len;
    desc_rec.seq              = m1_hdr.seq;
    desc_rec.ack              = m1_hdr.ack;
    desc_rec.flags            = m1_hdr.flags;
    desc_rec.window           = m1_hdr.window;
    desc_rec.opt_wscale_valid = m1_hdr.opt.wscale_valid;
    desc_rec.opt_wscale       = m1_hdr.opt.wscale;
    desc_rec.opt_mss_valid    = m1_hdr.opt.mss_valid;
    desc_rec.opt_mss          = m1_hdr.opt.mss;
    desc_rec.opt_sack_ok      = m1_hdr.opt.sack_ok;
    desc_rec.opt_ts_valid     = m1_hdr.opt.ts_valid;
    desc_rec.opt_ts_val       = m1_hdr.opt.ts_val;
    desc_rec.opt_ts_ecr       = m1_hdr.opt.ts_ecr;

    cmd_rec                   = '0;
    cmd_rec.handle            = m1_side.handle;
    cmd_rec.frame_len         = m1_side.stored_len;
    cmd_rec.cells             = m1_side.cells;
    cmd_rec.port              = m1_side.port;
    cmd_rec.reason            = reason;
    cmd_rec.bypass            = bypass;
  end

  // ---------------------------------------------------------------------
  // RESULT FIFOS
  // ---------------------------------------------------------------------
  assign desc.valid      = desc_out_valid;
  assign frame_cmd.valid = cmd_out_valid;

  ndp_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m1_valid && to_desc),
      .in_ready (desc_in_ready),
      .in_data  (desc_rec),
      .out_valid(desc_out_valid),
      .out_ready(desc.ready),
      .out_data (desc.data),
      .count    (desc_count)
  );

  ndp_fifo #(
      .WIDTH($bits(frame_cmd_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m1_valid && !to_desc),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_rec),
      .out_valid(cmd_out_valid),
      .out_ready(frame_cmd.ready),
      .out_data (frame_cmd.data),
      .count    (cmd_count)
  );

endmodule
