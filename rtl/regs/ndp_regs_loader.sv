// Image loader: reads a DFA image over AXI4 and writes the engine tables.
module ndp_regs_loader
  import ndp_pkg::*;
#(
    parameter int STAGE_DEPTH = 512,
    parameter int PAUSE_LEVEL = 256
) (
    input logic clk,
    input logic rst_n,

    input logic                  start,
    input logic [AXI_ADDR_W-7:0] image_beat, // image base in 64-byte beats

    ndp_axi_if.master axi,
    ndp_tab_if.loader tab,

    output logic               busy,
    output logic               tables_written,  // first table write of a load
    output logic               done,
    output logic               error,
    output logic [STATE_W-1:0] start_state
);

  localparam int BEAT_W = 13;
  localparam int BURST_BEATS = 64;
  localparam int BURST_W = $clog2(BURST_BEATS + 1);
  localparam int PAGE_BEATS_W = 6;  // 4 KB of 64-byte beats
  localparam int BEAT_SHIFT = 6;
  localparam int STAGE_W = $clog2(STAGE_DEPTH + 1);
  localparam int FIXED_BEATS = IMG_HDR_BEATS + IMG_CMAP_BEATS + IMG_ACCEPT_BEATS + IMG_MLIST_BEATS;
  localparam logic [BEAT_W-1:0] MIN_BEATS = BEAT_W'(FIXED_BEATS + 1);
  localparam logic [2:0] ARSIZE_64 = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef enum logic [1:0] {
    LD_IDLE,
    LD_RUN,
    LD_DRAIN,
    LD_FINISH
  } load_state_e;

  load_state_e                  state;
  logic        [AXI_ADDR_W-1:0] next_addr;
  logic        [    BEAT_W-1:0] issued;  // beats requested
  logic        [    BEAT_W-1:0] received;  // beats returned
  logic        [    BEAT_W-1:0] limit;  // beats of the image, known after the header
  logic        [    BEAT_W-1:0] written;  // table beats written
  logic        [    BEAT_W-1:0] reserved;  // staging entries promised to requested beats
  logic                         header_seen;
  logic                         header_ok;
  logic                         any_written;

  // HEADER FIELDS
  logic        [          31:0] hdr_magic;
  logic        [          15:0] hdr_states;
  logic        [   STATE_W-1:0] hdr_start;
  logic                         hdr_check;  // header registered, check this cycle
  logic                         hdr_bad;

  // READ ISSUE
  logic        [    BEAT_W-1:0] remaining;
  logic        [   BURST_W-1:0] page_room;
  logic        [   BURST_W-1:0] burst_len;
  logic                         issue;

  // READ DATA
  logic                         beat_take;
  logic                         beat_error;
  logic                         beat_header;
  logic                         stage_push;

  // TABLE WRITES
  logic                         stage_valid;
  logic        [    DATA_W-1:0] stage_data;
  logic        [   STAGE_W-1:0] stage_count;
  logic                         stage_pop;
  logic                         write_go;
  logic                         last_write;
  tab_sel_e                     sel;
  logic        [          11:0] index;
  logic        [          11:0] index_end;  // last index of the current table

  assign busy = (state != LD_IDLE);

  // READ ISSUE
  // Bursts stop at 4 KB pages and are only issued when the staging buffer
  // can take every beat, so read data is never refused.
  assign remaining = limit - issued;
  assign page_room = BURST_W'(BURST_BEATS) - BURST_W'(next_addr[BEAT_SHIFT+:PAGE_BEATS_W]);
  assign burst_len = (remaining < BEAT_W'(page_room)) ? BURST_W'(remaining) : page_room;
  assign issue = (state == LD_RUN) && !axi.arvalid && (issued != limit) && !hdr_bad &&
                 (reserved + BEAT_W'(burst_len) <= BEAT_W'(STAGE_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.arvalid <= 1'b0;
      axi.araddr  <= '0;
      axi.arlen   <= '0;
    end else if (issue) begin
      axi.arvalid <= 1'b1;
      axi.araddr  <= next_addr;
      axi.arlen   <= 8'(burst_len - BURST_W'(1));
    end else if (axi.arready) begin
      axi.arvalid <= 1'b0;
    end
  end

  // WRITE CHANNELS
  assign axi.awvalid = 1'b0;
  assign axi.awid    = AXI_ID_LOADER;
  assign axi.awaddr  = '0;
  assign axi.awlen   = '0;
  assign axi.awsize  = ARSIZE_64;
  assign axi.awburst = BURST_INCR;
  assign axi.wvalid  = 1'b0;
  assign axi.wdata   = '0;
  assign axi.wstrb   = '0;
  assign axi.wlast   = 1'b0;
  assign axi.bready  = 1'b0;

  // The write channels are idle, so their inputs are only collected here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_write;
  assign unused_write = ^{axi.awready, axi.wready, axi.bvalid, axi.bid, axi.bresp, axi.rlast};
  /* verilator lint_on UNUSEDSIGNAL */

  assign axi.arid    = AXI_ID_LOADER;
  assign axi.arsize  = ARSIZE_64;
  assign axi.arburst = BURST_INCR;

  // READ DATA
  assign axi.rready  = busy;
  assign beat_take   = axi.rvalid && axi.rready;
  assign beat_error  = beat_take && ((axi.rresp != 2'b00) || (axi.rid != AXI_ID_LOADER));
  assign beat_header = beat_take && !header_seen;
  assign stage_push  = beat_take && header_seen && !beat_error && (state == LD_RUN);

  always_ff @(posedge clk) begin
    if (beat_header) begin
      hdr_magic  <= axi.rdata[31:0];
      hdr_states <= axi.rdata[47:32];
      hdr_start  <= axi.rdata[83:72];
    end
  end

  assign hdr_bad = hdr_check && ((hdr_magic != IMG_MAGIC) || (hdr_states == '0) ||
                                 (hdr_states > 16'(STATES)));

  // STAGING BUFFER
  // Pushes are covered by the reservation count, so the ready output is open.
  /* verilator lint_off PINCONNECTEMPTY */
  ndp_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_push),
      .in_ready (),
      .in_data  (axi.rdata),
      .out_valid(stage_valid),
      .out_ready(stage_pop),
      .out_data (stage_data),
      .count    (stage_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // PAUSE
  // Scanning is paused once enough beats are staged to cover the misses that
  // share the read channel, or once the whole image is in.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tab.pause_req <= 1'b0;
    end else if (state != LD_RUN) begin
      tab.pause_req <= 1'b0;
    end else if (header_ok && ((stage_count >= STAGE_W'(PAUSE_LEVEL)) || (received == limit))) begin
      tab.pause_req <= 1'b1;
    end
  end

  // TABLE WRITES
  assign tab.swap   = 1'b0;
  assign write_go   = (state == LD_RUN) && tab.pause_req && tab.paused && stage_valid;
  assign last_write = write_go && (written == limit - BEAT_W'(2));
  assign stage_pop  = write_go || (state == LD_DRAIN);

  always_comb begin
    unique case (sel)
      TW_CMAP:   index_end = 12'(IMG_CMAP_BEATS - 1);
      TW_ACCEPT: index_end = 12'(IMG_ACCEPT_BEATS - 1);
      TW_MLIST:  index_end = 12'(IMG_MLIST_BEATS - 1);
      default:   index_end = '1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tab.wr_valid <= 1'b0;
      tab.wr_sel   <= TW_CMAP;
      tab.wr_index <= '0;
    end else begin
      tab.wr_valid <= write_go;
      if (write_go) begin
        tab.wr_sel   <= sel;
        tab.wr_index <= index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_go) begin
      tab.wr_data <= stage_data;
    end
  end

  // LOAD SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= LD_IDLE;
      next_addr      <= '0;
      issued         <= '0;
      received       <= '0;
      limit          <= '0;
      written        <= '0;
      reserved       <= '0;
      header_seen    <= 1'b0;
      header_ok      <= 1'b0;
      hdr_check      <= 1'b0;
      any_written    <= 1'b0;
      sel            <= TW_CMAP;
      index          <= '0;
      tables_written <= 1'b0;
      done           <= 1'b0;
      error          <= 1'b0;
      start_state    <= '0;
    end else begin
      tables_written <= write_go && !any_written;
      done           <= 1'b0;
      error          <= 1'b0;
      hdr_check      <= beat_header;

      if (issue) begin
        next_addr <= next_addr + (AXI_ADDR_W'(burst_len) << BEAT_SHIFT);
        issued    <= issued + BEAT_W'(burst_len);
      end
      if (beat_take) begin
        received <= received + BEAT_W'(1);
      end
      if (beat_header) begin
        header_seen <= 1'b1;
      end

      // Staging entries are promised when a burst is issued and given back as
      // the header is read and as each beat is written to the tables.
      reserved <= reserved + (issue ? BEAT_W'(burst_len) : '0) - (beat_header ? BEAT_W'(1) : '0)
                - (write_go ? BEAT_W'(1) : '0);

      if (write_go) begin
        written     <= written + BEAT_W'(1);
        any_written <= 1'b1;
        if (index == index_end) begin
          index <= '0;
          sel   <= tab_sel_e'(sel + 3'd1);
        end else begin
          index <= index + 12'd1;
        end
      end

      unique case (state)
        LD_IDLE: begin
          if (start) begin
            state       <= LD_RUN;
            next_addr   <= {image_beat, BEAT_SHIFT'(0)};
            issued      <= '0;
            received    <= '0;
            limit       <= MIN_BEATS;
            written     <= '0;
            reserved    <= '0;
            header_seen <= 1'b0;
            header_ok   <= 1'b0;
            any_written <= 1'b0;
            sel         <= TW_CMAP;
            index       <= '0;
          end
        end

        LD_RUN: begin
          if (hdr_check && !hdr_bad) begin
            header_ok <= 1'b1;
            limit     <= BEAT_W'(FIXED_BEATS) + BEAT_W'(hdr_states);
          end
          if (hdr_bad || beat_error) begin
            state <= LD_DRAIN;
          end else if (last_write) begin
            state <= LD_FINISH;
          end
        end

        // Bursts already issued must still be taken before the loader stops.
        LD_DRAIN: begin
          if (!axi.arvalid && (received + (beat_take ? BEAT_W'(1) : '0) == issued) &&
              (stage_count == '0)) begin
            state <= LD_IDLE;
            error <= 1'b1;
          end
        end

        LD_FINISH: begin
          state       <= LD_IDLE;
          done        <= 1'b1;
          start_state <= hdr_start;
        end

        default: state <= LD_IDLE;
      endcase
    end
  end

endmodule
