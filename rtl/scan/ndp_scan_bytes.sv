// Byte stream of one engine: beat lanes to bytes and the class map.
module ndp_scan_bytes
  import ndp_pkg::*;
#(
    parameter int LANE_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic start,  // first byte of a job follows
    input logic flush,  // bytes of an abandoned job are dropped

    // BEATS
    input  logic              beat_valid,
    output logic              beat_ready,
    input  logic              beat_skip,   // beats consumed unread
    input  logic [DATA_W-1:0] beat_data,
    input  logic [LANE_W-1:0] beat_lo,
    input  logic [LANE_W-1:0] beat_hi,
    input  logic              beat_last,

    // CLASS MAP
    input logic                      cmap_load,  // swap: the staged map becomes active
    input logic [255:0][CLASS_W-1:0] cmap_next,

    // BYTES
    output logic               byte_valid,
    input  logic               byte_take,
    output logic [        7:0] byte_value,
    output logic [CLASS_W-1:0] byte_class,
    output logic [  LEN_W-1:0] byte_off,
    output logic               byte_last
);

  logic                           stream_on;
  logic                           lane_fresh;
  logic [LANE_W-1:0]              lane_ptr;
  logic [LANE_W-1:0]              lane;
  logic                           lane_end;
  logic                           produce;
  logic                           byte_ready;
  logic [ LEN_W-1:0]              stream_off;
  logic [     255:0][CLASS_W-1:0] class_map;

  // BYTE STREAM
  assign lane       = lane_fresh ? beat_lo : lane_ptr;
  assign lane_end   = (lane == beat_hi);
  assign byte_ready = !byte_valid || byte_take;
  assign produce    = stream_on && beat_valid && byte_ready && !flush;
  assign beat_ready = beat_skip || (produce && lane_end);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_on  <= 1'b0;
      lane_fresh <= 1'b1;
      lane_ptr   <= '0;
      stream_off <= '0;
    end else if (flush) begin
      stream_on <= 1'b0;
    end else if (start) begin
      stream_on  <= 1'b1;
      lane_fresh <= 1'b1;
      stream_off <= '0;
    end else if (produce) begin
      lane_fresh <= lane_end;
      lane_ptr   <= lane + LANE_W'(1'b1);
      stream_off <= stream_off + LEN_W'(1'b1);
      if (lane_end && beat_last) begin
        stream_on <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      byte_valid <= 1'b0;
    end else if (byte_ready) begin
      byte_valid <= produce;
    end
  end

  always_ff @(posedge clk) begin
    if (produce) begin
      byte_value <= beat_data[lane*8+:8];
      byte_off   <= stream_off;
      byte_last  <= lane_end && beat_last;
    end
  end

  // CLASS MAP
  always_ff @(posedge clk) begin
    if (cmap_load) begin
      class_map <= cmap_next;
    end
  end

  assign byte_class = class_map[byte_value];

endmodule
