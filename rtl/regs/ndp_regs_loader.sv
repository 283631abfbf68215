// Image loader: reads a DFA image over AXI4 and swaps it into the engine tables.
module ndp_regs_loader
  import ndp_pkg::*;
#(
    parameter int STAGE_DEPTH = 1024,
    parameter int PAUSE_LEVEL = 640
) (
    input logic clk,
    input logic rst_n,

    input logic                  start,
    input logic [AXI_ADDR_W-7:0] image_beat, // image base in 64-byte beats

    ndp_axi_if.master axi,
    ndp_tab_if.loader tab,

    output logic               busy,
    output logic               done,         // last busy cycle of a load that swapped
    output logic               error,        // last busy cycle of a load that failed
    output logic               scan_halted,
    output logic [  GEN_W-1:0] generation,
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
    LD_SWAP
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
  logic                         active;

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
  logic        [   BURST_W-1:0] burst_len_q;
  logic                         issue_ok;  // room for the next burst
  logic                         issue;

  // READ DATA
  logic                         r_valid;  // registered read beat
  logic                         r_bad;
  logic        [    DATA_W-1:0] r_data;
  logic                         beat_take;
  logic                         beat_error;
  logic                         beat_header;
  logic                         stage_push;

  // TABLE WRITES
  logic                         stage_valid;
  logic        [    DATA_W-1:0] stage_data;
  logic        [   STAGE_W-1:0] stage_count;
  logic                         stage_pop;
  logic                         row_phase;  // small tables written, rows next
  logic                         write_go;
  logic                         last_write;
  tab_sel_e                     sel;
  logic        [          11:0] index;
  logic        [          11:0] index_end;  // last index of the current table

  // The done and error pulses follow the return to idle by a cycle, and busy
  // covers them, so the status and interrupt bits are set at the edge at
  // which busy falls and a new load can never meet a late pulse.
  assign active = (state != LD_IDLE);
  assign busy = active || done || error;

  // READ ISSUE
  // Bursts stop at 4 KB pages and are only issued when the staging buffer
  // can take every beat, so read data is never refused. The next burst is
  // sized a cycle ahead. An issue holds arvalid for at least a cycle, so the
  // next issue always sees a size computed after the last one.
  assign remaining = limit - issued;
  assign page_room = BURST_W'(BURST_BEATS) - BURST_W'(next_addr[BEAT_SHIFT+:PAGE_BEATS_W]);
  assign burst_len = (remaining < BEAT_W'(page_room)) ? BURST_W'(remaining) : page_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_ok <= 1'b0;
    end else begin
      issue_ok <= (state == LD_RUN) && (issued != limit) &&
                  (reserved + BEAT_W'(burst_len) <= BEAT_W'(STAGE_DEPTH));
    end
  end

  always_ff @(posedge clk) begin
    burst_len_q <= burst_len;
  end

  assign issue = (state == LD_RUN) && !axi.arvalid && issue_ok && !hdr_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.arvalid <= 1'b0;
      axi.araddr  <= '0;
      axi.arlen   <= '0;
    end else if (issue) begin
      axi.arvalid <= 1'b1;
      axi.araddr  <= next_addr;
      axi.arlen   <= 8'(burst_len_q - BURST_W'(1));
    end else if (axi.arready) begin
      axi.arvalid <= 1'b0;
    end
  end

  assign tab.generation  = generation;
  assign tab.start_state = start_state;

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
  // Beats are registered with their error check before any count sees them,
  // because the read data comes from the arbiter's slice with its fan-out.
  assign axi.rready = active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= axi.rvalid && axi.rready;
    end
  end

  always_ff @(posedge clk) begin
    if (axi.rvalid) begin
      r_data <= axi.rdata;
      r_bad  <= (axi.rresp != 2'b00) || (axi.rid != AXI_ID_LOADER);
    end
  end

  assign beat_take   = r_valid;
  assign beat_error  = r_valid && r_bad;
  assign beat_header = r_valid && !header_seen;
  assign stage_push  = r_valid && header_seen && !r_bad && (state == LD_RUN);

  always_ff @(posedge clk) begin
    if (beat_header) begin
      hdr_magic  <= r_data[31:0];
      hdr_states <= r_data[47:32];
      hdr_start  <= r_data[83:72];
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
      .in_data  (r_data),
      .out_valid(stage_valid),
      .out_ready(stage_pop),
      .out_data (stage_data),
      .count    (stage_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // PAUSE
  // The small tables go to the bank not in use while scanning goes on. The
  // engines are paused for the rows once enough of them are staged to cover
  // the beats that misses take from the read channel during the pause, or
  // once the whole image is in. The pause ends in the cycle the generation
  // and start state advance.
  assign row_phase = (sel == TW_ROW);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tab.pause_req <= 1'b0;
    end else if ((state != LD_RUN) || hdr_bad || beat_error) begin
      tab.pause_req <= 1'b0;
    end else if (header_ok && row_phase &&
                 ((stage_count >= STAGE_W'(PAUSE_LEVEL)) || (received == limit))) begin
      tab.pause_req <= 1'b1;
    end
  end

  // SCAN HALTED
  // An error counts as during the pause when the loader sees it (a cycle after
  // its R handshake) while pause_req is high, beats of bursts issued before the
  // pause included. The pause then falls at the next edge, where scan halts.
  // An error seen in the cycle whose edge would raise pause_req gives no pause.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_halted <= 1'b1;
    end else if (state == LD_SWAP) begin
      scan_halted <= 1'b0;
    end else if ((state == LD_RUN) && tab.pause_req && beat_error) begin
      scan_halted <= 1'b1;
    end
  end

  // TABLE WRITES
  // No row is written in the cycle an error is seen, because the pause falls
  // at its edge and the write would reach the copies after it.
  assign tab.swap = (state == LD_SWAP);
  assign write_go = (state == LD_RUN) && header_ok && stage_valid && (!row_phase || tab.paused) &&
                    !beat_error;
  assign last_write = write_go && (written == limit - BEAT_W'(2));
  assign stage_pop = write_go || (state == LD_DRAIN);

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
      state       <= LD_IDLE;
      next_addr   <= '0;
      issued      <= '0;
      received    <= '0;
      limit       <= '0;
      written     <= '0;
      reserved    <= '0;
      header_seen <= 1'b0;
      header_ok   <= 1'b0;
      hdr_check   <= 1'b0;
      sel         <= TW_CMAP;
      index       <= '0;
      done        <= 1'b0;
      error       <= 1'b0;
      generation  <= '0;
      start_state <= '0;
    end else begin
      done      <= 1'b0;
      error     <= 1'b0;
      hdr_check <= beat_header;

      if (issue) begin
        next_addr <= next_addr + (AXI_ADDR_W'(burst_len_q) << BEAT_SHIFT);
        issued    <= issued + BEAT_W'(burst_len_q);
      end
      if (beat_take) begin
        received <= received + BEAT_W'(1);
      end
      if (beat_header) begin
        header_seen <= 1'b1;
      end

      // Staging entries are promised when a burst is issued and given back as
      // the header is read and as each beat is written to the tables.
      reserved <= reserved + (issue ? BEAT_W'(burst_len_q) : '0) - (beat_header ? BEAT_W'(1) : '0)
                - (write_go ? BEAT_W'(1) : '0);

      if (write_go) begin
        written <= written + BEAT_W'(1);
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
            state <= LD_SWAP;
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

        // The last row reaches the copies two cycles after this one, before
        // the engines see the pause end.
        LD_SWAP: begin
          state       <= LD_IDLE;
          done        <= 1'b1;
          generation  <= generation + GEN_W'(1);
          start_state <= hdr_start;
        end

        default: state <= LD_IDLE;
      endcase
    end
  end

endmodule
