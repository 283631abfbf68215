// Proof harness of the action unit's pick stage: header jobs and the sent flag.
module ndp_act_pick_formal
  import ndp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  cfg_t                           cfg,
    input  logic      [              63:0] timestamp,
    input  logic                           fill_valid,
    input  fill_t                          fill,
    input  logic                           open_valid,
    input  logic      [       ENTRY_W-1:0] open_entry,
    input  logic                           ends_req_valid,
    input  logic      [       ENTRY_W-1:0] ends_req_entry,
    input  ends_rsp_t                      ends_word,  // segment end RAM, cut by the script

    // INPUT CHANNELS
    input  logic                           verdict_valid,
    input  verdict_t                       verdict_data,
    output logic                           verdict_ready,
    input  logic                           parse_valid,
    input  frame_cmd_t                     parse_data,
    output logic                           parse_ready,
    input  logic                           tcp_valid,
    input  frame_cmd_t                     tcp_data,
    output logic                           tcp_ready,
    input  logic                           disp_valid,
    input  frame_cmd_t                     disp_data,
    output logic                           disp_ready,

    // BUFFER READS
    output logic                           egress_req_valid,
    input  logic                           egress_req_ready,
    output logic      [        CELL_W-1:0] egress_req_cell,
    output logic      [               1:0] egress_req_beat,
    output logic                           egress_req_tag,
    input  logic                           egress_rsp_valid,
    input  logic      [        DATA_W-1:0] egress_rsp_data,
    input  logic      [        CELL_W-1:0] egress_rsp_next,
    input  logic                           egress_rsp_tag,
    output logic                           hdr_req_valid,
    input  logic                           hdr_req_ready,
    output logic      [        CELL_W-1:0] hdr_req_cell,
    output logic      [               1:0] hdr_req_beat,
    output logic                           hdr_req_tag,
    input  logic                           hdr_rsp_valid,
    input  logic      [        DATA_W-1:0] hdr_rsp_data,
    input  logic      [        CELL_W-1:0] hdr_rsp_next,
    input  logic                           hdr_rsp_tag,

    // OUTPUT CHANNELS
    output logic                           free_valid,
    input  logic                           free_ready,
    output logic      [        CELL_W-1:0] free_data,
    output logic                           pin_valid,
    input  logic                           pin_ready,
    output pin_rel_t                       pin_data,
    output logic                           reset_valid,
    input  logic                           reset_ready,
    output reset_cmd_t                     reset_data,
    output logic                           tx_valid,
    input  logic                           tx_ready,
    output logic      [        DATA_W-1:0] tx_data,
    output logic      [        KEEP_W-1:0] tx_keep,
    output logic                           tx_last,
    output logic      [               7:0] tx_user,
    output logic                           tx_dest,
    output logic                           alert_valid,
    input  logic                           alert_ready,
    output logic      [       ALERT_W-1:0] alert_data,
    output logic      [     ALERT_W/8-1:0] alert_keep,
    output logic                           alert_last,
    output logic                           alert_user,
    output logic                           alert_dest,

    // EVENTS AND ENDS
    output logic                           tx_frame_evt,
    output logic                           tx_host_evt,
    output logic                           drop_evt,
    output reason_e                        drop_reason,
    output logic                           host_evt,
    output reason_e                        host_reason,
    output logic                           alert_evt,
    output logic                           alert_lost_evt,
    output logic                           rst_sent_evt,
    output logic                           ends_req_ready,
    output logic                           ends_rsp_valid,
    output ends_rsp_t                      ends_rsp,

    // PICK STAGE
    // Ports, so that both copies of the script keep them and compare them.
    output logic                           sent_read,
    output logic                           job_sent
);

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // RESET IN THE FIRST CYCLE
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // CHANNELS
  ndp_hs_if #(.T(verdict_t)) verdict (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_hs_if #(.T(frame_cmd_t)) parse_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_hs_if #(.T(frame_cmd_t)) tcp_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_hs_if #(.T(frame_cmd_t)) disp_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_hs_if #(.T(logic [CELL_W-1:0])) free (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_hs_if #(.T(pin_rel_t)) pin_rel (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_hs_if #(.T(reset_cmd_t)) reset_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_pbuf_rd_if #(.TAG_W(1)) egress_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_pbuf_rd_if #(.TAG_W(1)) hdr_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_axis_if #(
      .DATA_W(DATA_W),
      .USER_W(8),
      .DEST_W(1)
  ) tx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ndp_axis_if #(
      .DATA_W(ALERT_W),
      .USER_W(1),
      .DEST_W(1)
  ) alert (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign verdict.valid       = verdict_valid;
  assign verdict.data        = verdict_data;
  assign verdict_ready       = verdict.ready;
  assign parse_cmd.valid     = parse_valid;
  assign parse_cmd.data      = parse_data;
  assign parse_ready         = parse_cmd.ready;
  assign tcp_cmd.valid       = tcp_valid;
  assign tcp_cmd.data        = tcp_data;
  assign tcp_ready           = tcp_cmd.ready;
  assign disp_cmd.valid      = disp_valid;
  assign disp_cmd.data       = disp_data;
  assign disp_ready          = disp_cmd.ready;

  assign egress_req_valid    = egress_rd.req_valid;
  assign egress_rd.req_ready = egress_req_ready;
  assign egress_req_cell     = egress_rd.req_cell;
  assign egress_req_beat     = egress_rd.req_beat;
  assign egress_req_tag      = egress_rd.req_tag;
  assign egress_rd.rsp_valid = egress_rsp_valid;
  assign egress_rd.rsp_data  = egress_rsp_data;
  assign egress_rd.rsp_next  = egress_rsp_next;
  assign egress_rd.rsp_tag   = egress_rsp_tag;
  assign hdr_req_valid       = hdr_rd.req_valid;
  assign hdr_rd.req_ready    = hdr_req_ready;
  assign hdr_req_cell        = hdr_rd.req_cell;
  assign hdr_req_beat        = hdr_rd.req_beat;
  assign hdr_req_tag         = hdr_rd.req_tag;
  assign hdr_rd.rsp_valid    = hdr_rsp_valid;
  assign hdr_rd.rsp_data     = hdr_rsp_data;
  assign hdr_rd.rsp_next     = hdr_rsp_next;
  assign hdr_rd.rsp_tag      = hdr_rsp_tag;

  assign free_valid          = free.valid;
  assign free.ready          = free_ready;
  assign free_data           = free.data;
  assign pin_valid           = pin_rel.valid;
  assign pin_rel.ready       = pin_ready;
  assign pin_data            = pin_rel.data;
  assign reset_valid         = reset_cmd.valid;
  assign reset_cmd.ready     = reset_ready;
  assign reset_data          = reset_cmd.data;
  assign tx_valid            = tx.tvalid;
  assign tx.tready           = tx_ready;
  assign tx_data             = tx.tdata;
  assign tx_keep             = tx.tkeep;
  assign tx_last             = tx.tlast;
  assign tx_user             = tx.tuser;
  assign tx_dest             = tx.tdest;
  assign alert_valid         = alert.tvalid;
  assign alert.tready        = alert_ready;
  assign alert_data          = alert.tdata;
  assign alert_keep          = alert.tkeep;
  assign alert_last          = alert.tlast;
  assign alert_user          = alert.tuser;
  assign alert_dest          = alert.tdest;

  // DESIGN
  ndp_act u_act (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .timestamp     (timestamp),
      .fill_valid    (fill_valid),
      .fill          (fill),
      .open_valid    (open_valid),
      .open_entry    (open_entry),
      .verdict       (verdict),
      .parse_cmd     (parse_cmd),
      .tcp_cmd       (tcp_cmd),
      .egress_rd     (egress_rd),
      .hdr_rd        (hdr_rd),
      .free          (free),
      .pin_rel       (pin_rel),
      .reset_cmd     (reset_cmd),
      .tx            (tx),
      .alert         (alert),
      .tx_frame_evt  (tx_frame_evt),
      .tx_host_evt   (tx_host_evt),
      .drop_evt      (drop_evt),
      .drop_reason   (drop_reason),
      .host_evt      (host_evt),
      .host_reason   (host_reason),
      .alert_evt     (alert_evt),
      .alert_lost_evt(alert_lost_evt),
      .disp_cmd      (disp_cmd),
      .rst_sent_evt  (rst_sent_evt),
      .ends_req_valid(ends_req_valid),
      .ends_req_ready(ends_req_ready),
      .ends_req_entry(ends_req_entry),
      .ends_rsp_valid(ends_rsp_valid),
      .ends_rsp      (ends_rsp)
  );

  // HEADER JOBS HELD
  // A frame holds a header job from the cycle its job is taken until its
  // commit takes the record.
  logic       look_hdr;
  logic [2:0] held;
  logic       held_ok;
  logic       ready_ok;

  assign look_hdr = u_act.look.from_verdict &&
                    ((u_act.look.n_match != '0) || u_act.look.reset_rule ||
                     u_act.look.rst_honoured);
  assign sent_read = u_act.pick_valid && u_act.pick_hdr && u_act.pick_hdr_sent;
  assign held = 3'(sent_read) + 3'(u_act.look_valid && look_hdr) +
                3'(u_act.commit_valid && u_act.commit_hdr);

  assign held_ok  = !started || (u_act.u_hdr.outstanding == held);
  assign ready_ok = !started || !u_act.pick_valid || !u_act.pick_hdr || u_act.pick_hdr_sent ||
                    u_act.hdr_job_ready;

  always_comb begin
    assert (held_ok);
    assert (ready_ok);
  end

  // JOB TAKEN
  // Set when the pick's header job is taken and cleared when a new frame is
  // picked. The script drives the design's sent flag from this register in
  // the second copy.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_sent <= 1'b0;
    end else if (u_act.source_take) begin
      job_sent <= 1'b0;
    end else if (u_act.u_hdr.job_take) begin
      job_sent <= 1'b1;
    end
  end

endmodule
