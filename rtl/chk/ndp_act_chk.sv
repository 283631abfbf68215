// Rules of ndp_act: output channels, egress beats, reset order and alert loss.
module ndp_act_chk
  import ndp_pkg::*;
#(
    parameter int LOST_W    = 8,
    parameter int RST_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                    free_valid,
    input logic                    free_ready,
    input logic       [CELL_W-1:0] free_data,
    input logic                    pin_valid,
    input logic                    pin_ready,
    input pin_rel_t                pin_data,
    input logic                    reset_valid,
    input logic                    reset_ready,
    input reset_cmd_t              reset_data,

    input logic                 tx_valid,
    input logic                 tx_ready,
    input logic [   DATA_W-1:0] tx_data,
    input logic [   KEEP_W-1:0] tx_keep,
    input logic                 tx_last,
    input logic [          7:0] tx_user,
    input logic                 tx_dest,
    input logic                 alert_valid,
    input logic                 alert_ready,
    input logic [  ALERT_W-1:0] alert_data,
    input logic [ALERT_W/8-1:0] alert_keep,
    input logic                 alert_last,

    input logic              egress_req_valid,
    input logic              egress_req_ready,
    input logic [CELL_W-1:0] egress_req_cell,
    input logic [       1:0] egress_req_beat,
    input logic              hdr_req_valid,
    input logic              hdr_req_ready,
    input logic [CELL_W-1:0] hdr_req_cell,
    input logic [       1:0] hdr_req_beat,

    input logic              commit_fire,
    input logic              commit_valid,
    input logic              send_reset,
    input logic              seg_update,
    input logic              commit_moves_end,
    input logic              rst_pair,
    input logic              commit_honoured,
    input logic              rst_behind,
    input logic              frame_push,
    input logic              commit_frame_sent,
    input logic              commit_forward,
    input logic              commit_reset_rule,
    input logic              flag_we,
    input logic              commit_rst_sent,
    input logic              commit_hdr,
    input logic              commit_halted,
    input logic              halt_alert,
    input logic [       2:0] alert_records,
    input logic              hdr_rec_valid,
    input logic              drop_evt,
    input logic              host_evt,
    input logic              tx_frame_evt,
    input logic              tx_host_evt,
    input logic [LOST_W-1:0] lost_count,

    input logic                           commit_flag,
    input logic                           commit_open,
    input logic                           rst_req_valid,
    input logic                           rst_req_ready,
    input logic [$clog2(RST_DEPTH+1)-1:0] rst_req_count,
    input logic                           rst_end_valid,
    input logic [$clog2(RST_DEPTH+1)-1:0] rst_end_count,
    input logic                           tx_rst,

    input reason_e                                commit_reason,
    input logic    [$clog2(int'(RSN_CLOSED))-1:0] host_index,

    input logic               commit_tracked,
    input logic               pin_push,
    input logic               end_push,
    input logic               end_done,
    input logic               query_take,
    input logic [ENTRY_W-1:0] query_entry,
    input logic               query_answer,
    input logic               fill_valid,
    input logic [ENTRY_W-1:0] fill_entry,

    input logic               open_valid,
    input logic [ENTRY_W-1:0] open_entry,
    input logic               open_clear,
    input logic [ENTRY_W-1:0] commit_entry,
    input logic               look_valid,
    input logic               look_tracked,
    input logic [ENTRY_W-1:0] look_entry
);

  // START-UP GUARD
  logic reset_seen;

  ndp_chk_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  localparam int KEEP_CNT_W = $clog2(KEEP_W + 1);
  localparam logic [$clog2(RST_DEPTH+1)-1:0] RST_FULL = ($clog2(RST_DEPTH + 1))'(RST_DEPTH);

  logic                  rst_second_beat;
  logic [KEEP_CNT_W-1:0] tx_bytes;

  assign tx_bytes = KEEP_CNT_W'($countones(tx_keep));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rst_second_beat <= 1'b0;
    end else if (tx_valid && tx_ready && tx_rst) begin
      rst_second_beat <= !tx_last;
    end
  end

  // OUTPUT CHANNELS
  ndp_chk_hs #(
      .WIDTH(CELL_W)
  ) u_free (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(free_valid),
      .ready(free_ready),
      .data (free_data)
  );

  ndp_chk_hs #(
      .WIDTH($bits(pin_rel_t))
  ) u_pin_rel (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(pin_valid),
      .ready(pin_ready),
      .data (pin_data)
  );

  ndp_chk_hs #(
      .WIDTH($bits(reset_cmd_t))
  ) u_reset_cmd (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(reset_valid),
      .ready(reset_ready),
      .data (reset_data)
  );

  ndp_chk_hs #(
      .WIDTH(DATA_W + KEEP_W + 1 + 8 + 1)
  ) u_tx (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tx_valid),
      .ready(tx_ready),
      .data ({tx_data, tx_keep, tx_last, tx_user, tx_dest})
  );

  ndp_chk_hs #(
      .WIDTH(ALERT_W + 1)
  ) u_alert (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(alert_valid),
      .ready(alert_ready),
      .data ({alert_data, alert_last})
  );

  ndp_chk_hs #(
      .WIDTH(CELL_W + 2)
  ) u_egress_req (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(egress_req_valid),
      .ready(egress_req_ready),
      .data ({egress_req_cell, egress_req_beat})
  );

  ndp_chk_hs #(
      .WIDTH(CELL_W + 2)
  ) u_hdr_req (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(hdr_req_valid),
      .ready(hdr_req_ready),
      .data ({hdr_req_cell, hdr_req_beat})
  );

  // EGRESS BEATS
  a_tx_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tx_valid && !tx_last |-> &tx_keep);

  a_tx_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tx_valid |-> tx_keep[0] && ((tx_keep & (tx_keep + KEEP_W'(1'b1))) == '0));

  a_tx_forward_reason :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tx_valid && !tx_dest |-> tx_user[4:0] == '0);

  a_alert_keep :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) alert_valid |-> &alert_keep);

  // COMMIT
  a_reset_before_pin :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    commit_fire && send_reset |-> commit_rst_sent);

  // Only a segment that occupies sequence space, and no RST, moves the end.
  a_end_moves_with_space :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    commit_fire && seg_update |-> commit_moves_end);

  a_header_before_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    commit_fire && commit_hdr |-> hdr_rec_valid);

  // A NO_IMAGE verdict raises its halt alert and nothing else.
  a_halt_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    commit_valid && commit_halted |-> alert_records == 3'(halt_alert));

  // EVENTS
  a_frame_event_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(drop_evt && host_evt));

  a_tx_event_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !(tx_frame_evt && tx_host_evt));

  // RST REQUESTS
  // Requests wait for room rather than being dropped, and each request has
  // exactly one read of the segment ends behind it.
  a_rst_request_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_req_valid |-> rst_req_ready);

  a_rst_request_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_req_count <= RST_FULL);

  a_rst_ends_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_end_valid |-> rst_end_count != RST_FULL);

  a_rst_ends_follow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_end_count <= rst_req_count);

  a_rst_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_req_valid |-> !commit_flag || commit_open);

  a_rst_with_command :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rst_req_valid |-> commit_fire && (send_reset ? commit_rst_sent : rst_pair));

  // PAIR OF AN HONOURED RST
  // Only a forwarded RST and RULE or BLOCKED give a pair, which sends no
  // reset-flow command and leaves the reset bit. A forwarded RST enters the
  // egress queue ahead of its pair's marker.
  a_pair_honoured :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    commit_valid && rst_pair |-> commit_honoured && !commit_reset_rule && !send_reset &&
                                 (commit_forward || (commit_reason == RSN_RULE) ||
                                  (commit_reason == RSN_BLOCKED)));

  a_pair_behind_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    commit_fire && rst_behind |-> commit_frame_sent && !frame_push);

  a_pair_no_command :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    commit_valid && rst_pair |-> !reset_valid);

  a_pair_keeps_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    commit_fire && rst_pair && !commit_open |-> !flag_we);

  // RST FRAMES
  // An RST is one beat of 60 or 62 bytes (IPv4) or a full beat and a last
  // beat of 10, 14 or 18 bytes (IPv6), and leaves as a forwarded frame.
  a_rst_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tx_valid && tx_rst && !rst_second_beat |->
      (tx_last ? (tx_bytes == 60 || tx_bytes == 62) : &tx_keep));

  a_rst_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tx_valid && tx_rst && rst_second_beat |->
      tx_last && (tx_bytes == 10 || tx_bytes == 14 || tx_bytes == 18));

  a_rst_forward :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tx_valid && tx_rst |-> !tx_dest);

  a_lost_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lost_count != '1);

  // SEGMENT ENDS AGAINST PIN RELEASES
  // A tracked verdict's end update enters the segment-end queue no later
  // than its pin enters the pin queue, so ndp_flow never takes the pin
  // before the update is queued. A query then sees every update queued by
  // the cycle it was taken, and its entry is not filled before its answer.
  /* verilator lint_off BLKSEQ */
  logic               tracked_pins     [$];
  logic [       31:0] ends_queued;
  logic [       31:0] ends_done;
  logic [       31:0] tracked_released;
  logic [       31:0] query_needs      [$];
  logic [ENTRY_W-1:0] query_open       [$];
  logic               release_ok;
  logic               answer_ok;
  logic               fill_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracked_pins.delete();
      query_needs.delete();
      query_open.delete();
      ends_queued      <= '0;
      ends_done        <= '0;
      tracked_released <= '0;
      release_ok       <= 1'b1;
      answer_ok        <= 1'b1;
      fill_ok          <= 1'b1;
    end else begin
      release_ok <= 1'b1;
      answer_ok  <= 1'b1;
      fill_ok    <= 1'b1;

      if (pin_valid && pin_ready) begin
        if (tracked_pins.size() == 0) begin
          release_ok <= 1'b0;
        end else begin
          if (tracked_pins[0]) begin
            if (tracked_released + 32'd1 > ends_queued) begin
              release_ok <= 1'b0;
            end
            tracked_released <= tracked_released + 32'd1;
          end
          void'(tracked_pins.pop_front());
        end
      end
      if (pin_push) begin
        tracked_pins.push_back(commit_tracked);
      end

      if (query_answer) begin
        if (query_needs.size() == 0) begin
          answer_ok <= 1'b0;
        end else begin
          if (ends_done < query_needs[0]) begin
            answer_ok <= 1'b0;
          end
          void'(query_needs.pop_front());
          void'(query_open.pop_front());
        end
      end
      if (query_take) begin
        query_needs.push_back(ends_queued + 32'(end_push));
        query_open.push_back(query_entry);
      end

      if (fill_valid) begin
        foreach (query_open[position]) begin
          if (query_open[position] == fill_entry) begin
            fill_ok <= 1'b0;
          end
        end
      end

      ends_queued <= ends_queued + 32'(end_push);
      ends_done   <= ends_done + 32'(end_done);
    end
  end
  /* verilator lint_on BLKSEQ */

  a_end_before_release :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_ok);

  a_query_behind_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) answer_ok);

  a_fill_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_ok);

  // OPEN MARKS
  // The notice, a fill and the first verdict's commit never write the mark
  // of one entry in one cycle.
  a_mark_fill_notice :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fill_valid && open_valid |-> fill_entry != open_entry);

  a_mark_notice_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    open_valid && open_clear |-> open_entry != commit_entry);

  a_mark_fill_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fill_valid && open_clear |-> fill_entry != commit_entry);

  // No tracked verdict of the entry is in the look stage in the cycle of
  // its notice or in the two after it.
  logic [1:0]              notice_seen;
  logic [1:0][ENTRY_W-1:0] notice_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_seen <= '0;
    end else begin
      notice_seen <= {notice_seen[0], open_valid};
    end
  end

  always_ff @(posedge clk) begin
    notice_entry <= {notice_entry[0], open_entry};
  end

  a_notice_before_lookup :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    look_valid && look_tracked |->
      !(open_valid && (open_entry == look_entry)) &&
      !(notice_seen[0] && (notice_entry[0] == look_entry)) &&
      !(notice_seen[1] && (notice_entry[1] == look_entry)));

  c_open_commit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) open_clear);

  // CLASS POLICY INDEX
  a_commit_reason :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    commit_valid |-> 32'(commit_reason) < REASONS);

  a_host_index :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    commit_valid |-> 32'(host_index) < REASONS);

  a_host_index_reason :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    commit_valid && (commit_reason < RSN_CLOSED) |-> 32'(host_index) == 32'(commit_reason));

endmodule

bind ndp_act ndp_act_chk u_act_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .free_valid      (free.valid),
    .free_ready      (free.ready),
    .free_data       (free.data),
    .pin_valid       (pin_rel.valid),
    .pin_ready       (pin_rel.ready),
    .pin_data        (pin_rel.data),
    .reset_valid     (reset_cmd.valid),
    .reset_ready     (reset_cmd.ready),
    .reset_data      (reset_cmd.data),
    .tx_valid        (tx.tvalid),
    .tx_ready        (tx.tready),
    .tx_data         (tx.tdata),
    .tx_keep         (tx.tkeep),
    .tx_last         (tx.tlast),
    .tx_user         (tx.tuser),
    .tx_dest         (tx.tdest),
    .alert_valid     (alert.tvalid),
    .alert_ready     (alert.tready),
    .alert_data      (alert.tdata),
    .alert_keep      (alert.tkeep),
    .alert_last      (alert.tlast),
    .egress_req_valid(egress_rd.req_valid),
    .egress_req_ready(egress_rd.req_ready),
    .egress_req_cell (egress_rd.req_cell),
    .egress_req_beat (egress_rd.req_beat),
    .hdr_req_valid   (hdr_rd.req_valid),
    .hdr_req_ready   (hdr_rd.req_ready),
    .hdr_req_cell    (hdr_rd.req_cell),
    .hdr_req_beat    (hdr_rd.req_beat),
    .commit_fire     (commit_fire),
    .commit_valid    (commit_valid),
    .send_reset      (send_reset),
    .seg_update      (seg_update),
    .commit_moves_end(commit.moves_end),
    .rst_pair        (rst_pair),
    .commit_honoured (commit.rst_honoured),
    .rst_behind      (rst_behind),
    .frame_push      (frame_push),
    .commit_frame_sent(commit_frame_sent),
    .commit_forward  (fate == FATE_FORWARD),
    .commit_reset_rule(commit.reset_rule),
    .flag_we         (flag_we),
    .commit_rst_sent (commit_rst_sent),
    .commit_hdr      (commit_hdr),
    .commit_halted   (commit.halted),
    .halt_alert      (halt_alert),
    .alert_records   (alert_records),
    .hdr_rec_valid   (hdr_rec_valid),
    .drop_evt        (drop_evt),
    .host_evt        (host_evt),
    .tx_frame_evt    (tx_frame_evt),
    .tx_host_evt     (tx_host_evt),
    .lost_count      (u_alert.lost_count),
    .commit_flag     (commit_flag),
    .commit_open     (commit_open),
    .rst_req_valid   (u_rst.req_valid),
    .rst_req_ready   (u_rst.req_ready),
    .rst_req_count   (u_rst.req_count),
    .rst_end_valid   (u_rst.end_valid),
    .rst_end_count   (u_rst.u_ends.count),
    .tx_rst          (u_egress.out_rst),
    .commit_reason   (commit.reason),
    .host_index      (host_index),
    .commit_tracked  (commit.tracked),
    .pin_push        (commit_fire && commit.pinned),
    .end_push        (u_segend.upd_valid && u_segend.upd_ready),
    .end_done        (u_segend.stage_done && !u_segend.stage.query),
    .query_take      (u_segend.query_take),
    .query_entry     (u_segend.query_entry),
    .query_answer    (u_segend.query_rsp_valid),
    .fill_valid      (fill_valid),
    .fill_entry      (fill.entry),
    .open_valid      (open_valid),
    .open_entry      (open_entry),
    .open_clear      (open_clear),
    .commit_entry    (commit.entry),
    .look_valid      (look_valid),
    .look_tracked    (look.tracked),
    .look_entry      (look.entry)
);
