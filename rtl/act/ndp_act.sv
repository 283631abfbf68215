// Verdict execution: frame fate, pin release, reset state, egress and alerts.
module ndp_act
  import ndp_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the class policy bits are used here.
    input  cfg_t                            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [       63:0] timestamp,
    input  logic                            fill_valid,
    input  fill_t                           fill,
    input  logic                            open_valid,
    input  logic              [ENTRY_W-1:0] open_entry,
           ndp_hs_if.dst                    verdict,
           ndp_hs_if.dst                    parse_cmd,
           ndp_hs_if.dst                    tcp_cmd,
           ndp_pbuf_rd_if.src               egress_rd,
           ndp_pbuf_rd_if.src               hdr_rd,
           ndp_hs_if.src                    free,
           ndp_hs_if.src                    pin_rel,
           ndp_hs_if.src                    reset_cmd,
           ndp_axis_if.src                  tx,
           ndp_axis_if.src                  alert,
    output logic                            tx_frame_evt,
    output logic                            tx_host_evt,
    output logic                            drop_evt,
    output reason_e                         drop_reason,
    output logic                            host_evt,
    output reason_e                         host_reason,
    output logic                            alert_evt,
    output logic                            alert_lost_evt,
           ndp_hs_if.dst                    disp_cmd,
    output logic                            rst_sent_evt,
    input  logic                            ends_req_valid,
    output logic                            ends_req_ready,
    input  logic              [ENTRY_W-1:0] ends_req_entry,
    output logic                            ends_rsp_valid,
    output ends_rsp_t                       ends_rsp
);

  localparam int SOURCES = 4;
  localparam int SRC_VERDICT = 0;
  localparam int SRC_TCP = 1;
  localparam int SRC_PARSE = 2;
  localparam int SRC_DISP = 3;
  localparam int PIN_DEPTH = 4;
  localparam int DROP_DEPTH = 4;
  localparam int HDR_DEPTH = 4;
  localparam int RST_DEPTH = 4;
  localparam int PIN_CNT_W = $clog2(PIN_DEPTH + 1);
  localparam int DROP_CNT_W = $clog2(DROP_DEPTH + 1);
  localparam logic [PIN_CNT_W-1:0] PIN_FULL = PIN_CNT_W'(PIN_DEPTH);
  localparam logic [DROP_CNT_W-1:0] DROP_FULL = DROP_CNT_W'(DROP_DEPTH);
  localparam int ADDR_BITS = 128;
  localparam int PORT_BITS = 32;
  localparam int L2_BITS = 160;
  localparam logic [2:0] MATCH_LIMIT = 3'(MAX_MATCHES);
  localparam logic [PORT_W-1:0] PAIR_BIT = 1;  // inline ports pair as 0-1, 2-3, 4-5, 6-7

  typedef enum logic [1:0] {
    FATE_FORWARD = 2'd0,
    FATE_HOST    = 2'd1,
    FATE_DROP    = 2'd2
  } fate_e;

  // One decision, from a verdict or a frame command
  typedef struct packed {
    logic                     from_verdict;
    logic                     tracked;        // verdict of a tracked job
    logic                     pinned;
    logic                     reset_rule;     // matched with a reset action, or NO_IMAGE
    logic                     rst_honoured;   // honoured RST of a tracked flow
    logic                     halted;         // NO_IMAGE verdict
    verdict_e                 verdict;
    reason_e                  reason;
    logic [CELL_W-1:0]        handle;
    logic [LEN_W-1:0]         frame_len;
    logic [FRAME_CELLS_W-1:0] cells_sub;
    logic [PORT_W-1:0]        port;
    logic [ENTRY_W-1:0]       entry;
    logic                     dir;
    logic                     fin;
    logic                     moves_end;      // carries data, SYN or FIN, and no RST
    logic [31:0]              seq;
    logic [31:0]              ack;
    logic [LEN_W-1:0]         pay_len;
    logic [31:0]              seg_end;
    logic                     prior_valid;
    logic [31:0]              prior_nxt;
    logic                     restart_alert;
    logic [2:0]               n_match;
    logic                     overflow;
    match_t [MAX_MATCHES-1:0] match;
    logic [GEN_W-1:0]         gen;
    logic [FLOW_ID_W-1:0]     flow_id;
    logic                     is_v6;
    logic [7:0]               l3_off;
    logic [7:0]               src_off;
    logic [7:0]               dst_off;
    logic [OFF_W-1:0]         l4_off;
  } item_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Ordering and record fields of the job are not needed to act on it.
  verdict_t                       verdict_in;
  /* verilator lint_on UNUSEDSIGNAL */
  frame_cmd_t                     parse_in;
  frame_cmd_t                     tcp_in;
  frame_cmd_t                     disp_in;
  item_t                          verdict_item;
  item_t                          parse_item;
  item_t                          tcp_item;
  item_t                          disp_item;

  logic       [      SOURCES-1:0] source_valid;
  logic       [      SOURCES-1:0] source_req;  // waiting since the last cycle
  logic       [      SOURCES-1:0] source_grant;
  item_t                          source_item;
  logic                           source_take;

  logic                           pick_valid;
  logic                           pick_open;
  item_t                          pick;
  logic                           pick_hdr;
  logic                           pick_hdr_sent;
  logic                           pick_go;
  logic                           hdr_job_ready;

  logic                           look_valid;
  logic                           look_ready;
  item_t                          look;
  logic                           look_go;
  logic                           look_flag;
  logic                           look_open;

  logic                           commit_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Header offsets and segment lengths are spent in the earlier stages.
  item_t                          commit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           commit_flag;
  logic                           commit_open;     // first verdict of a new connection
  logic                           commit_rst_sent;
  logic                           commit_frame_sent;
  logic                           commit_hdr;
  logic                           commit_fire;
  logic                           commit_alert;
  logic                           halt_alert;
  logic                           flow_reset;
  logic                           send_reset;
  logic                           rst_pair;
  logic                           rst_request;
  logic                           rst_behind;
  logic                           frame_push;
  fate_e                          fate;
  reason_e                        fate_reason;
  logic                           seg_update;
  logic       [              7:0] egress_user;

  logic       [CACHE_ENTRIES-1:0] reset_flag;
  logic                           flag_we;
  logic                           flag_value;
  logic       [CACHE_ENTRIES-1:0] open_mark;
  logic                           open_clear;
  logic                           ends_open;

  logic                           hdr_rec_valid;
  logic       [    ADDR_BITS-1:0] hdr_src;
  logic       [    ADDR_BITS-1:0] hdr_dst;
  logic       [    PORT_BITS-1:0] hdr_ports;
  logic       [      L2_BITS-1:0] hdr_l2;
  logic                           rst_ready;
  logic                           ends_valid;
  logic       [              1:0] ends_flags;
  logic       [             63:0] ends_seq;
  logic                           rst_beat_valid;
  logic                           rst_beat_ready;
  logic       [       DATA_W-1:0] rst_beat_data;
  logic       [       KEEP_W-1:0] rst_beat_keep;
  logic                           rst_beat_last;
  logic                           rst_beat_final;
  logic                           rst_beat_empty;
  logic       [              7:0] rst_beat_user;
  logic                           egress_ready;
  logic                           drop_ready;
  logic                           pin_ready;
  logic                           seg_ready;
  logic                           alert_job_ready;
  logic       [              2:0] alert_records;
  logic       [              2:0] lost_add;

  logic                           drop_free_valid;
  logic       [       CELL_W-1:0] drop_free_handle;
  logic                           egress_free_valid;
  logic       [       CELL_W-1:0] egress_free_handle;
  logic       [              1:0] free_req;
  logic       [              1:0] free_grant;
  logic                           free_load;
  logic                           free_valid_q;
  logic       [       CELL_W-1:0] free_handle_q;
  pin_rel_t                       pin_in;
  reset_cmd_t                     reset_out;
  pin_rel_t                       pin_out;
  logic       [    PIN_CNT_W-1:0] pin_count;
  logic       [   DROP_CNT_W-1:0] drop_count;

  // CLASS POLICY
  // Reasons from CLOSED up are always dropped, whatever their host bit says.
  // Only the host bits below CLOSED are read, through the reason's low bits.
  localparam int HOST_REASON_W = $clog2(int'(RSN_CLOSED));

  logic [2**HOST_REASON_W-1:0] host_bits;
  logic [   HOST_REASON_W-1:0] host_index;
  logic                        host_bit;

  assign host_bits  = cfg.class_host[2**HOST_REASON_W-1:0];
  assign host_index = commit.reason[HOST_REASON_W-1:0];
  assign host_bit   = (commit.reason < RSN_CLOSED) && host_bits[host_index];

  // INPUT ITEMS
  assign verdict_in = verdict.data;
  assign parse_in   = parse_cmd.data;
  assign tcp_in     = tcp_cmd.data;
  assign disp_in    = disp_cmd.data;

  always_comb begin
    verdict_item = '0;
    verdict_item.from_verdict = 1'b1;
    verdict_item.tracked = !verdict_in.job.pseudo;
    verdict_item.pinned = !verdict_in.job.pseudo;
    // A verdict decided without an image resets the flow as a reset rule does.
    verdict_item.reset_rule = (verdict_in.matched && (verdict_in.action == RA_RESET)) ||
                              verdict_in.halted;
    verdict_item.halted = verdict_in.halted;
    verdict_item.rst_honoured = !verdict_in.job.pseudo && !verdict_in.job.hold &&
                                verdict_in.job.flags[TCP_RST];
    verdict_item.verdict = verdict_in.verdict;
    verdict_item.reason = verdict_in.reason;
    verdict_item.handle = verdict_in.job.handle;
    verdict_item.frame_len = verdict_in.job.frame_len;
    verdict_item.cells_sub = verdict_in.job.counted ? verdict_in.job.cells : '0;
    verdict_item.port = verdict_in.job.port;
    verdict_item.entry = verdict_in.job.entry;
    verdict_item.dir = verdict_in.job.dir;
    verdict_item.fin = verdict_in.job.flags[TCP_FIN];
    verdict_item.moves_end = !verdict_in.job.flags[TCP_RST] &&
                             ((verdict_in.job.pay_len != '0) || verdict_in.job.flags[TCP_SYN] ||
                              verdict_in.job.flags[TCP_FIN]);
    verdict_item.seq = verdict_in.job.seq;
    verdict_item.ack = verdict_in.job.ack;
    verdict_item.pay_len = verdict_in.job.pay_len;
    verdict_item.prior_valid = verdict_in.job.prior_valid && !verdict_in.job.pseudo;
    verdict_item.prior_nxt = verdict_in.job.prior_nxt;
    verdict_item.restart_alert = verdict_in.restarted && (verdict_in.job.kind != SK_RESTART);
    verdict_item.n_match = (verdict_in.n_match > MATCH_LIMIT) ? MATCH_LIMIT : verdict_in.n_match;
    verdict_item.overflow = verdict_in.overflow;
    verdict_item.match = verdict_in.match;
    verdict_item.gen = verdict_in.gen;
    verdict_item.flow_id = verdict_in.job.flow_id;
    verdict_item.is_v6 = verdict_in.job.is_v6;
    verdict_item.l3_off = verdict_in.job.l3_off;
    verdict_item.src_off = verdict_in.job.src_off;
    verdict_item.dst_off = verdict_in.job.dst_off;
    verdict_item.l4_off = verdict_in.job.l4_off;
  end

  function automatic item_t cmd_item(input frame_cmd_t cmd);
    item_t item;
    item           = '0;
    item.pinned    = cmd.pinned;
    item.verdict   = cmd.bypass ? VD_FORWARD : VD_CLASS;
    item.reason    = cmd.bypass ? RSN_NONE : cmd.reason;
    item.handle    = cmd.handle;
    item.frame_len = cmd.frame_len;
    item.cells_sub = cmd.counted ? cmd.cells : '0;
    item.port      = cmd.port;
    item.entry     = cmd.entry;
    return item;
  endfunction

  assign parse_item              = cmd_item(parse_in);
  assign tcp_item                = cmd_item(tcp_in);
  assign disp_item               = cmd_item(disp_in);

  // SOURCE ARBITRATION
  // Only a source that has waited a cycle is granted, as it holds its item
  // until taken, and only into an empty pick stage. No ready then depends on
  // an input through gates, and the unit takes an item every other cycle.
  assign source_valid[SRC_VERDICT] = verdict.valid;
  assign source_valid[SRC_TCP]     = tcp_cmd.valid;
  assign source_valid[SRC_PARSE]   = parse_cmd.valid;
  assign source_valid[SRC_DISP]    = disp_cmd.valid;
  assign pick_open                 = !pick_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_req <= '0;
    end else begin
      source_req <= source_valid & ~(source_take ? source_grant : '0);
    end
  end

  ndp_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (source_req),
      .advance(pick_open),
      .grant  (source_grant)
  );

  assign verdict.ready   = pick_open && source_grant[SRC_VERDICT];
  assign tcp_cmd.ready   = pick_open && source_grant[SRC_TCP];
  assign parse_cmd.ready = pick_open && source_grant[SRC_PARSE];
  assign disp_cmd.ready  = pick_open && source_grant[SRC_DISP];
  assign source_take     = pick_open && (|source_req);

  always_comb begin
    case (1'b1)
      source_grant[SRC_VERDICT]: source_item = verdict_item;
      source_grant[SRC_TCP]:     source_item = tcp_item;
      source_grant[SRC_DISP]:    source_item = disp_item;
      default:                   source_item = parse_item;
    endcase
  end

  // PICK STAGE
  // A frame with match alerts, a reset or an honoured RST has its header read
  // requested here, two stages ahead of the commit that needs it.
  assign pick_hdr   = pick.from_verdict &&
                      ((pick.n_match != '0) || pick.reset_rule || pick.rst_honoured);
  assign pick_go    = pick_valid && look_ready && (!pick_hdr || pick_hdr_sent || hdr_job_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid    <= 1'b0;
      pick_hdr_sent <= 1'b0;
    end else begin
      if (source_take) begin
        pick_valid <= 1'b1;
      end else if (pick_go) begin
        pick_valid <= 1'b0;
      end
      if (source_take) begin
        pick_hdr_sent <= 1'b0;
      end else if (pick_valid && pick_hdr && hdr_job_ready) begin
        pick_hdr_sent <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (source_take) begin
      pick <= source_item;
    end
  end

  // LOOK STAGE
  // The reset flag and the open mark are read here. A value written by the
  // commit or cleared by a fill in the same cycle is forwarded. The read is
  // taken when the verdict moves on, so one held behind a waiting commit
  // reads again in the cycle that commit fires.
  assign look_go    = look_valid && (!commit_valid || commit_fire);
  assign look_ready = !look_valid || look_go;

  always_comb begin
    if (!look.tracked) begin
      look_flag = 1'b0;
    end else if (fill_valid && fill.entry == look.entry) begin
      look_flag = 1'b0;
    end else if (flag_we && commit.entry == look.entry) begin
      look_flag = flag_value;
    end else begin
      look_flag = reset_flag[look.entry];
    end
  end

  always_comb begin
    if (!look.tracked) begin
      look_open = 1'b0;
    end else if (fill_valid && fill.entry == look.entry) begin
      look_open = 1'b0;
    end else if (open_clear && commit.entry == look.entry) begin
      look_open = 1'b0;
    end else begin
      look_open = open_mark[look.entry];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
    end else if (pick_go) begin
      look_valid <= 1'b1;
    end else if (look_go) begin
      look_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_go) begin
      look         <= pick;
      look.seg_end <= pick.seq + 32'(pick.pay_len) + 32'(pick.fin);
    end
  end

  // DECISION
  always_comb begin
    flow_reset  = commit.tracked && commit_flag && !commit_open;
    send_reset  = commit.tracked && commit.reset_rule && !flow_reset;
    fate        = FATE_DROP;
    fate_reason = commit.reason;
    if (flow_reset) begin
      fate_reason = RSN_RESET_FLOW;
    end else if (commit.reset_rule) begin
      fate_reason = (commit.verdict == VD_DROP) ? commit.reason : RSN_RULE;
    end else begin
      case (commit.verdict)
        VD_FORWARD: begin
          fate        = FATE_FORWARD;
          fate_reason = RSN_NONE;
        end
        VD_DROP:  fate = FATE_DROP;
        VD_CLASS: fate = host_bit ? FATE_HOST : FATE_DROP;
        default:  fate = FATE_DROP;
      endcase
    end
    if (fate == FATE_HOST) begin
      egress_user = {commit.port, fate_reason};
    end else begin
      egress_user = {commit.port ^ PAIR_BIT, RSN_NONE};
    end
  end

  assign commit_hdr = commit.from_verdict &&
                      ((commit.n_match != '0) || commit.reset_rule || commit.rst_honoured);
  // A frame of a flow already reset takes RESET_FLOW and raises no halt alert.
  assign halt_alert = commit.halted && !flow_reset;
  assign commit_alert = (commit.n_match != '0) || commit.restart_alert || halt_alert;
  assign alert_records = commit.n_match + 3'(commit.restart_alert) + 3'(halt_alert);
  assign seg_update = commit.tracked && (fate == FATE_FORWARD) && commit.moves_end;

  // RST PAIR OF AN HONOURED RST
  // The flow closed when the RST was classed, so the pair goes without a
  // reset-flow command and the reset bit is left as it is. The end is read
  // after the commit, so a forwarded RST asks for a pair that the builder
  // sends only if the direction's end is valid and not at the RST's sequence
  // number. The RST itself enters the egress queue a cycle ahead of the
  // pair's marker.
  assign rst_pair    = commit.tracked && commit.rst_honoured && !commit.reset_rule &&
                       !flow_reset && ((fate == FATE_FORWARD) || (commit.reason == RSN_RULE) ||
                                       (commit.reason == RSN_BLOCKED));
  assign rst_request = send_reset || rst_pair;
  assign rst_behind  = rst_pair && (fate == FATE_FORWARD);
  assign frame_push  = commit_valid && rst_behind && !commit_frame_sent && egress_ready;

  // COMMIT STAGE
  // Every effect of a decision takes place in one cycle, once each queue it
  // needs has room. A reset command must be taken before the pin is released,
  // so the commit waits for it. An RST pair also needs room for its request
  // and its marker in the egress queue. Every tracked verdict, dropped ones
  // included, goes to the segment ends, where it may load the direction's N.
  // Its end update is queued in the cycle in which its pin enters the pin
  // queue, so an ends query that ndp_flow makes after taking the pin release
  // is answered behind the update.
  assign commit_fire = commit_valid &&
                       (!commit_hdr || hdr_rec_valid) &&
                       (!rst_request || (rst_ready && egress_ready)) &&
                       (!send_reset || commit_rst_sent) &&
                       (!rst_behind || commit_frame_sent) &&
                       (!commit.pinned || pin_ready) &&
                       ((fate == FATE_DROP) ? drop_ready : egress_ready) &&
                       (!commit.tracked || seg_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid      <= 1'b0;
      commit_rst_sent   <= 1'b0;
      commit_frame_sent <= 1'b0;
    end else begin
      if (look_go) begin
        commit_valid <= 1'b1;
      end else if (commit_fire) begin
        commit_valid <= 1'b0;
      end
      if (look_go) begin
        commit_rst_sent <= 1'b0;
      end else if (reset_cmd.valid && reset_cmd.ready) begin
        commit_rst_sent <= 1'b1;
      end
      if (look_go) begin
        commit_frame_sent <= 1'b0;
      end else if (frame_push) begin
        commit_frame_sent <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (look_go) begin
      commit      <= look;
      commit_flag <= look_flag;
      commit_open <= look_open;
    end
  end

  // RESET FLAGS
  // A fill wins over a commit to the same entry, which cannot happen while
  // the entry is pinned.
  assign flag_we    = commit_fire && commit.tracked && (commit_open || send_reset);
  assign flag_value = send_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_flag <= '0;
    end else begin
      if (flag_we) begin
        reset_flag[commit.entry] <= flag_value;
      end
      if (fill_valid) begin
        reset_flag[fill.entry] <= 1'b0;
      end
    end
  end

  // OPEN MARKS
  // Set by ndp_tcp's open notice when rule 1 reopens a flow, and cleared by
  // the first tracked verdict of the entry and by a fill. The writers never
  // name one entry in one cycle. If they did, the notice would win over the
  // commit.
  assign open_clear = commit_fire && commit.tracked && commit_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_mark <= '0;
    end else begin
      if (open_clear) begin
        open_mark[commit.entry] <= 1'b0;
      end
      if (open_valid) begin
        open_mark[open_entry] <= 1'b1;
      end
      if (fill_valid) begin
        open_mark[fill.entry] <= 1'b0;
      end
    end
  end

  // An ends query of a marked entry is answered with both ends cleared, as
  // the first verdict would leave them. The mark is taken with the query,
  // and a commit in the same cycle queues its update ahead of it.
  always_comb begin
    if (fill_valid && fill.entry == ends_req_entry) begin
      ends_open = 1'b0;
    end else if (open_clear && commit.entry == ends_req_entry) begin
      ends_open = 1'b0;
    end else begin
      ends_open = open_mark[ends_req_entry];
    end
  end

  // RESET COMMAND
  assign reset_cmd.valid = commit_valid && send_reset && !commit_rst_sent;
  assign reset_out       = '{entry: commit.entry, dir: commit.dir};
  assign reset_cmd.data  = reset_out;

  // PIN RELEASE
  // Room is judged from the count alone, so no ready from outside the unit
  // reaches the commit.
  assign pin_ready       = (pin_count != PIN_FULL);
  assign pin_in          = '{entry: commit.entry, cells_sub: commit.cells_sub};

  /* verilator lint_off PINCONNECTEMPTY */
  ndp_fifo #(
      .WIDTH($bits(pin_rel_t)),
      .DEPTH(PIN_DEPTH)
  ) u_pin_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_fire && commit.pinned),
      .in_ready (),
      .in_data  (pin_in),
      .out_valid(pin_rel.valid),
      .out_ready(pin_rel.ready),
      .out_data (pin_out),
      .count    (pin_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pin_rel.data = pin_out;

  // HEADER READS
  ndp_act_hdr #(
      .DEPTH(HDR_DEPTH)
  ) u_hdr (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (pick_valid && pick_hdr && !pick_hdr_sent),
      .job_ready  (hdr_job_ready),
      .job_handle (pick.handle),
      .job_is_v6  (pick.is_v6),
      .job_src_off(pick.src_off),
      .job_dst_off(pick.dst_off),
      .job_l4_off (pick.l4_off),
      .rd         (hdr_rd),
      .rec_valid  (hdr_rec_valid),
      .rec_ready  (commit_fire && commit_hdr),
      .rec_src    (hdr_src),
      .rec_dst    (hdr_dst),
      .rec_ports  (hdr_ports),
      .rec_l2     (hdr_l2)
  );

  // SEGMENT ENDS
  ndp_act_segend u_segend (
      .clk            (clk),
      .rst_n          (rst_n),
      .fill_valid     (fill_valid),
      .fill           (fill),
      .upd_valid      (commit_fire && commit.tracked),
      .upd_ready      (seg_ready),
      .upd_entry      (commit.entry),
      .upd_dir        (commit.dir),
      .upd_end        (commit.seg_end),
      .upd_prior_valid(commit.prior_valid),
      .upd_prior_nxt  (commit.prior_nxt),
      .upd_advance    (seg_update),
      .upd_fresh      (commit_open),
      .upd_read       (rst_request),
      .ends_valid     (ends_valid),
      .ends_flags     (ends_flags),
      .ends_seq       (ends_seq),
      .query_valid    (ends_req_valid),
      .query_ready    (ends_req_ready),
      .query_entry    (ends_req_entry),
      .query_open     (ends_open),
      .query_rsp_valid(ends_rsp_valid),
      .query_rsp      (ends_rsp)
  );

  // RST GENERATION
  ndp_act_rst #(
      .DEPTH(RST_DEPTH)
  ) u_rst (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (commit_fire && rst_request),
      .req_ready (rst_ready),
      .req_behind(rst_behind),
      .req_dir   (commit.dir),
      .req_port  (commit.port),
      .req_is_v6 (commit.is_v6),
      .req_l3_off(commit.l3_off),
      .req_l2    (hdr_l2),
      .req_src   (hdr_src),
      .req_dst   (hdr_dst),
      .req_ports (hdr_ports),
      .req_seq   (commit.seq),
      .req_ack   (commit.ack),
      .end_valid (ends_valid),
      .end_flags (ends_flags),
      .end_seq   (ends_seq),
      .beat_valid(rst_beat_valid),
      .beat_ready(rst_beat_ready),
      .beat_data (rst_beat_data),
      .beat_keep (rst_beat_keep),
      .beat_last (rst_beat_last),
      .beat_final(rst_beat_final),
      .beat_empty(rst_beat_empty),
      .beat_user (rst_beat_user)
  );

  // EGRESS
  ndp_act_egress u_egress (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (frame_push || (commit_fire && (rst_request ||
                                                   ((fate != FATE_DROP) && !rst_behind)))),
      .in_ready    (egress_ready),
      .in_handle   (commit.handle),
      .in_frame_len(commit.frame_len),
      .in_host     (fate == FATE_HOST),
      .in_user     (egress_user),
      .in_rst      (commit_fire && rst_request),
      .rd          (egress_rd),
      .rst_valid   (rst_beat_valid),
      .rst_ready   (rst_beat_ready),
      .rst_data    (rst_beat_data),
      .rst_keep    (rst_beat_keep),
      .rst_last    (rst_beat_last),
      .rst_final   (rst_beat_final),
      .rst_empty   (rst_beat_empty),
      .rst_user    (rst_beat_user),
      .tx          (tx),
      .free_valid  (egress_free_valid),
      .free_ready  (free_load && free_grant[1]),
      .free_handle (egress_free_handle),
      .tx_frame_evt(tx_frame_evt),
      .tx_host_evt (tx_host_evt),
      .rst_sent_evt(rst_sent_evt)
  );

  // DROPPED CHAINS
  assign drop_ready = (drop_count != DROP_FULL);
  /* verilator lint_off PINCONNECTEMPTY */
  ndp_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(DROP_DEPTH)
  ) u_drop_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_fire && (fate == FATE_DROP)),
      .in_ready (),
      .in_data  (commit.handle),
      .out_valid(drop_free_valid),
      .out_ready(free_load && free_grant[0]),
      .out_data (drop_free_handle),
      .count    (drop_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // FREE PORT
  // The merged request is registered, so the handle offered never changes
  // while it waits.
  assign free_req  = {egress_free_valid, drop_free_valid};
  assign free_load = (!free_valid_q || free.ready) && (|free_req);

  ndp_rr_arb #(
      .N(2)
  ) u_free_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (free_req),
      .advance(free_load),
      .grant  (free_grant)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else if (free_load) begin
      free_valid_q <= 1'b1;
    end else if (free.ready) begin
      free_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (free_load) begin
      free_handle_q <= free_grant[0] ? drop_free_handle : egress_free_handle;
    end
  end

  assign free.valid = free_valid_q;
  assign free.data  = free_handle_q;

  // ALERTS
  assign lost_add   = (commit_fire && commit_alert && !alert_job_ready) ? alert_records : 3'd0;

  ndp_act_alert u_alert (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (commit_fire && commit_alert && alert_job_ready),
      .job_ready     (alert_job_ready),
      .job_restart   (commit.restart_alert),
      .job_halt      (halt_alert),
      .job_tracked   (commit.tracked),
      .job_n_match   (commit.n_match),
      .job_overflow  (commit.overflow),
      .job_match     (commit.match),
      .job_is_v6     (commit.is_v6),
      .job_dir       (commit.dir),
      .job_port      (commit.port),
      .job_gen       (commit.gen),
      .job_seq       (commit.seq),
      .job_flow_id   (commit.flow_id),
      .job_time      (timestamp),
      .job_src       (hdr_src),
      .job_dst       (hdr_dst),
      .job_ports     (hdr_ports),
      .lost_add      (lost_add),
      .alert         (alert),
      .alert_evt     (alert_evt),
      .alert_lost_evt(alert_lost_evt)
  );

  // FRAME EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_evt    <= 1'b0;
      host_evt    <= 1'b0;
      drop_reason <= RSN_NONE;
      host_reason <= RSN_NONE;
    end else begin
      drop_evt <= commit_fire && (fate == FATE_DROP);
      host_evt <= commit_fire && (fate == FATE_HOST);
      if (commit_fire && fate == FATE_DROP) begin
        drop_reason <= fate_reason;
      end
      if (commit_fire && fate == FATE_HOST) begin
        host_reason <= fate_reason;
      end
    end
  end

endmodule
