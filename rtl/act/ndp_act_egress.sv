// Egress queue and streamer: reads each queued chain out of the packet buffer.
module ndp_act_egress
  import ndp_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32,
    parameter int READ_DEPTH  = 8,   // beats requested and not yet sent
    parameter int FREE_DEPTH  = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic              [CELL_W-1:0] in_handle,
    input  logic              [ LEN_W-1:0] in_frame_len,
    input  logic                           in_host,
    input  logic              [       7:0] in_user,
    input  logic                           in_rst,        // RST marker: the builder's next request
           ndp_pbuf_rd_if.src              rd,
    input  logic                           rst_valid,
    output logic                           rst_ready,
    input  logic              [DATA_W-1:0] rst_data,
    input  logic              [KEEP_W-1:0] rst_keep,
    input  logic                           rst_last,
    input  logic                           rst_final,
    input  logic                           rst_empty,     // request with no RST, nothing to send
    input  logic              [       7:0] rst_user,
           ndp_axis_if.src                 tx,
    output logic                           free_valid,
    input  logic                           free_ready,
    output logic              [CELL_W-1:0] free_handle,
    output logic                           tx_frame_evt,
    output logic                           tx_host_evt,
    output logic                           rst_sent_evt
);

  localparam int TAIL_W = $clog2(KEEP_W);
  localparam int BEATS_W = LEN_W - TAIL_W + 1;
  localparam int META_CNT_W = $clog2(READ_DEPTH + 1);
  localparam int FREE_CNT_W = $clog2(FREE_DEPTH + 1);
  localparam logic [BEATS_W-1:0] ONE_BEAT = 1;
  localparam logic [BEATS_W-1:0] CELL_BEATS = BEATS_W'(BEATS_PER_CELL);
  localparam logic [META_CNT_W-1:0] META_FULL = META_CNT_W'(READ_DEPTH);
  localparam logic [FREE_CNT_W:0] FREE_FULL = (FREE_CNT_W + 1)'(FREE_DEPTH);

  typedef struct packed {
    logic [CELL_W-1:0] handle;
    logic [LEN_W-1:0]  frame_len;
    logic              host;
    logic [7:0]        user;
    logic              rst;
  } frame_t;

  typedef struct packed {
    logic              rst;
    logic              last;
    logic [TAIL_W-1:0] tail;    // bytes in the last beat, 0 for 64
    logic              host;
    logic [7:0]        user;
    logic [CELL_W-1:0] handle;
  } meta_t;

  frame_t                  queue_in;
  frame_t                  queue_head;
  logic                    queue_valid;
  logic                    queue_take;
  logic                    marker_take;

  logic                    cur_valid;
  logic   [    CELL_W-1:0] cur_cell;
  logic   [           1:0] cur_beat;
  logic   [   BEATS_W-1:0] cur_left;
  logic   [    TAIL_W-1:0] cur_tail;
  logic                    cur_host;
  logic   [           7:0] cur_user;
  logic   [    CELL_W-1:0] cur_handle;
  logic                    cell_known;
  logic                    next_known;
  logic   [    CELL_W-1:0] next_cell;
  logic                    link_rsp;
  logic                    issue;
  logic                    issue_last;
  logic                    cell_end;
  logic   [   BEATS_W-1:0] head_beats;

  meta_t                   meta_in;
  meta_t                   meta_head;
  logic                    meta_valid;
  logic                    meta_push;
  logic                    meta_pop;
  logic                    data_load;
  logic                    rst_load;
  logic                    rst_beat_load;
  logic   [META_CNT_W-1:0] meta_count;
  logic                    data_valid;
  logic   [    DATA_W-1:0] data_head;
  logic                    out_load;
  logic                    out_free_room;
  logic   [FREE_CNT_W-1:0] free_count;

  logic                    out_valid;
  logic   [    DATA_W-1:0] out_data;
  logic   [    KEEP_W-1:0] out_keep;
  logic                    out_last;
  logic                    out_rst;
  logic                    out_host;
  logic   [           7:0] out_user;
  logic   [    CELL_W-1:0] out_handle;
  logic                    out_take;

  // EGRESS QUEUE
  assign queue_in = '{
          handle: in_handle,
          frame_len: in_frame_len,
          host: in_host,
          user: in_user,
          rst: in_rst
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ndp_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_take),
      .out_data (queue_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A zero length cannot come from the parser; it is sent as one beat.
  always_comb begin
    head_beats = BEATS_W'(queue_head.frame_len[LEN_W-1:TAIL_W]) +
                 BEATS_W'(queue_head.frame_len[TAIL_W-1:0] != '0);
    if (head_beats == '0) begin
      head_beats = ONE_BEAT;
    end
  end

  // READ REQUESTS
  // The link of a cell comes back with its beat 0, which is tagged when the
  // frame goes on past the cell. Only one such link is awaited at a time. A
  // link that arrives after the cell's last request is registered before use,
  // so that no response input reaches the request outputs through gates.
  assign link_rsp = rd.rsp_valid && rd.rsp_tag;
  assign issue_last = (cur_left == ONE_BEAT);
  assign cell_end = (cur_beat == 2'd3) && !issue_last;

  assign rd.req_valid = cur_valid && cell_known && (meta_count != META_FULL);
  assign rd.req_cell = cur_cell;
  assign rd.req_beat = cur_beat;
  assign rd.req_tag = (cur_beat == 2'd0) && (cur_left > CELL_BEATS);
  assign issue = rd.req_valid && rd.req_ready;

  // An RST marker reads nothing. It takes one metadata entry, in the cycle
  // after the previous frame's last request, and holds its place in the
  // order of beats.
  assign marker_take = queue_valid && queue_head.rst && !cur_valid && (meta_count != META_FULL);
  assign queue_take = queue_head.rst ? marker_take :
                      queue_valid && (!cur_valid || (issue && issue_last));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid  <= 1'b0;
      cell_known <= 1'b0;
      next_known <= 1'b0;
    end else begin
      if (queue_take && !queue_head.rst) begin
        cur_valid  <= 1'b1;
        cell_known <= 1'b1;
        next_known <= 1'b0;
      end else if (issue && issue_last) begin
        cur_valid <= 1'b0;
      end else if (issue && cell_end) begin
        cell_known <= next_known || link_rsp;
        next_known <= 1'b0;
      end else if (link_rsp) begin
        if (cell_known) begin
          next_known <= 1'b1;
        end else begin
          cell_known <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_take && !queue_head.rst) begin
      cur_cell   <= queue_head.handle;
      cur_beat   <= 2'd0;
      cur_left   <= head_beats;
      cur_tail   <= queue_head.frame_len[TAIL_W-1:0];
      cur_host   <= queue_head.host;
      cur_user   <= queue_head.user;
      cur_handle <= queue_head.handle;
    end else begin
      if (issue) begin
        cur_beat <= cur_beat + 2'd1;
        cur_left <= cur_left - ONE_BEAT;
      end
      if (issue && cell_end) begin
        cur_cell <= next_known ? next_cell : rd.rsp_next;
      end else if (link_rsp && !cell_known) begin
        cur_cell <= rd.rsp_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_rsp && cell_known && !(issue && cell_end)) begin
      next_cell <= rd.rsp_next;
    end
  end

  // BEAT METADATA AND DATA
  // Metadata is queued at the request and data at the response, in the same
  // order. The metadata count is the credit that keeps the data queue from
  // overflowing, since responses cannot be held back.
  assign meta_push = issue || marker_take;
  assign meta_in = '{
          rst: marker_take,
          last: issue_last,
          tail: cur_tail,
          host: cur_host,
          user: cur_user,
          handle: cur_handle
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ndp_fifo #(
      .WIDTH($bits(meta_t)),
      .DEPTH(READ_DEPTH)
  ) u_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_push),
      .in_ready (),
      .in_data  (meta_in),
      .out_valid(meta_valid),
      .out_ready(meta_pop),
      .out_data (meta_head),
      .count    (meta_count)
  );

  ndp_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(READ_DEPTH)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd.rsp_valid),
      .in_ready (),
      .in_data  (rd.rsp_data),
      .out_valid(data_valid),
      .out_ready(data_load),
      .out_data (data_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OUTPUT REGISTER
  // A last beat enters only if the free queue has room for its handle, so the
  // handle can be queued in the cycle the beat is taken. Under an RST marker
  // the beats come from the RST builder until its request ends. An empty
  // request only removes its marker.
  assign out_take = out_valid && tx.tready;
  assign out_free_room = ({1'b0, free_count} + (FREE_CNT_W + 1)'(out_valid && out_last)) < FREE_FULL;
  assign data_load = meta_valid && !meta_head.rst && data_valid && (!out_valid || tx.tready) &&
                     (!meta_head.last || out_free_room);
  assign rst_load = meta_valid && meta_head.rst && rst_valid &&
                    (rst_empty || !out_valid || tx.tready);
  assign rst_beat_load = rst_load && !rst_empty;
  assign out_load = data_load || rst_beat_load;
  assign meta_pop = data_load || (rst_load && rst_final);
  assign rst_ready = rst_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_load) begin
      out_valid <= 1'b1;
    end else if (out_take) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_beat_load) begin
      out_data <= rst_data;
      out_last <= rst_last;
      out_rst  <= 1'b1;
      out_host <= 1'b0;
      out_user <= rst_user;
      out_keep <= rst_keep;
    end else if (data_load) begin
      out_data   <= data_head;
      out_last   <= meta_head.last;
      out_rst    <= 1'b0;
      out_host   <= meta_head.host;
      out_user   <= meta_head.user;
      out_handle <= meta_head.handle;
      if (meta_head.last && meta_head.tail != '0) begin
        out_keep <= ~({KEEP_W{1'b1}} << meta_head.tail);
      end else begin
        out_keep <= '1;
      end
    end
  end

  assign tx.tvalid = out_valid;
  assign tx.tdata  = out_data;
  assign tx.tkeep  = out_keep;
  assign tx.tlast  = out_last;
  assign tx.tdest  = out_host;
  assign tx.tuser  = out_user;

  // CHAIN FREE
  /* verilator lint_off PINCONNECTEMPTY */
  ndp_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(FREE_DEPTH)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_take && out_last && !out_rst),
      .in_ready (),
      .in_data  (out_handle),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data (free_handle),
      .count    (free_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_frame_evt <= 1'b0;
      tx_host_evt  <= 1'b0;
      rst_sent_evt <= 1'b0;
    end else begin
      tx_frame_evt <= out_take && out_last && !out_host && !out_rst;
      tx_host_evt  <= out_take && out_last && out_host;
      rst_sent_evt <= out_take && out_last && out_rst;
    end
  end

endmodule
