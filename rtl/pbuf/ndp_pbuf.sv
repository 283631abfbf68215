// Packet buffer: four beat banks, cell chains, packet table and free port.
module ndp_pbuf
  import ndp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ndp_pbuf_wr_if.dst wr,
    ndp_pbuf_rd_if.dst scan_rd,
    ndp_pbuf_rd_if.dst egress_rd,
    ndp_pbuf_rd_if.dst hdr_rd,
    ndp_hs_if.dst      free,
    ndp_ptab_if.dst    ptab,

    output logic [CELL_W:0] free_cells
);

  localparam int PORTS = 3;
  localparam int PORT_SCAN = 0;
  localparam int PORT_EGR = 1;
  localparam int PORT_HDR = 2;
  localparam int BANKS = BEATS_PER_CELL;
  localparam int TAG_W = ENGINE_W;
  localparam int REQ_W = CELL_W + 2 + TAG_W;
  localparam int REQ_DEPTH = 4;
  localparam int REQ_CNT_W = $clog2(REQ_DEPTH + 1);
  localparam int META_W = CELL_W + FRAME_CELLS_W;
  localparam int JOB_W = $bits(job_t);

  logic                                    ports_open;

  // CELL SUPPLY AND RETURN
  logic                                    cell_valid;
  logic [       CELL_W-1:0]                new_cell;
  logic                                    cell_take;
  logic                                    splice_valid;
  logic [       CELL_W-1:0]                splice_head;
  logic [       CELL_W-1:0]                splice_last;
  logic [FRAME_CELLS_W-1:0]                splice_cells;

  // WRITE STAGE
  logic                                    bank_we;
  logic [              1:0]                bank_sel;
  logic [       CELL_W-1:0]                bank_cell;
  logic [       DATA_W-1:0]                bank_wdata;
  logic                                    meta_we;
  logic [       CELL_W-1:0]                meta_handle;
  logic [       CELL_W-1:0]                meta_last;
  logic [FRAME_CELLS_W-1:0]                meta_cells;

  // READ PORTS
  logic [        PORTS-1:0]                req_valid;
  logic [        PORTS-1:0]                req_ready;
  logic [        PORTS-1:0][    REQ_W-1:0] req_data;
  logic [        PORTS-1:0][REQ_CNT_W-1:0] req_count;
  logic [        PORTS-1:0]                head_valid;
  logic [        PORTS-1:0][    REQ_W-1:0] head_data;
  logic [        PORTS-1:0][   CELL_W-1:0] head_cell;
  logic [        PORTS-1:0][          1:0] head_beat;
  logic [        PORTS-1:0][    TAG_W-1:0] head_tag;
  logic [        PORTS-1:0]                granted;
  logic [        BANKS-1:0][    PORTS-1:0] bank_req;
  logic [        BANKS-1:0][    PORTS-1:0] bank_grant;
  logic [        PORTS-1:0][    BANKS-1:0] port_grant;
  logic [        PORTS-1:0][   CELL_W-1:0] link_data;

  logic [        BANKS-1:0]                bank_en;
  logic [        BANKS-1:0]                bank_wr;
  logic [        BANKS-1:0][   CELL_W-1:0] bank_addr;
  logic [        BANKS-1:0][   DATA_W-1:0] bank_rdata;
  logic [        BANKS-1:0]                bank_rd;
  logic [        BANKS-1:0]                bank_rd_q;
  logic [        BANKS-1:0][   DATA_W-1:0] bank_hold;

  logic [        PORTS-1:0]                stage1_valid;
  logic [        PORTS-1:0][          1:0] stage1_bank;
  logic [        PORTS-1:0][    TAG_W-1:0] stage1_tag;
  logic [        PORTS-1:0]                stage2_valid;
  logic [        PORTS-1:0][          1:0] stage2_bank;
  logic [        PORTS-1:0][    TAG_W-1:0] stage2_tag;
  logic [        PORTS-1:0][   CELL_W-1:0] stage2_next;

  logic [        PORTS-1:0]                rsp_valid;
  logic [        PORTS-1:0][   DATA_W-1:0] rsp_data;
  logic [        PORTS-1:0][   CELL_W-1:0] rsp_next;
  logic [        PORTS-1:0][    TAG_W-1:0] rsp_tag;

  // FREE PIPELINE
  logic                                    free_take;
  logic                                    free_stage_valid;
  logic [       CELL_W-1:0]                free_stage_handle;
  logic [       META_W-1:0]                meta_rdata;

  // PACKET TABLE PORT
  logic                                    ptab_rd_take;
  logic                                    ptab_rd_stage;
  logic [        JOB_W-1:0]                job_rdata;
  logic [       CELL_W-1:0]                next_rdata;

  // ALLOCATOR
  ndp_pbuf_alloc #(
      .READERS (PORTS),
      .PREFETCH(4)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .cell_valid  (cell_valid),
      .new_cell    (new_cell),
      .cell_take   (cell_take),
      .splice_valid(splice_valid),
      .splice_head (splice_head),
      .splice_last (splice_last),
      .splice_cells(splice_cells),
      .link_re     (granted),
      .link_addr   (head_cell),
      .link_data   (link_data),
      .free_cells  (free_cells)
  );

  // WRITER
  ndp_pbuf_wr u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr         (wr),
      .cell_valid (cell_valid),
      .new_cell   (new_cell),
      .cell_take  (cell_take),
      .bank_we    (bank_we),
      .bank_sel   (bank_sel),
      .bank_cell  (bank_cell),
      .bank_data  (bank_wdata),
      .meta_we    (meta_we),
      .meta_handle(meta_handle),
      .meta_last  (meta_last),
      .meta_cells (meta_cells)
  );

  // FRAME METADATA
  ndp_ram_1r1w #(
      .WIDTH(META_W),
      .DEPTH(CELLS)
  ) u_meta (
      .clk  (clk),
      .we   (meta_we),
      .waddr(meta_handle),
      .wdata({meta_last, meta_cells}),
      .re   (free_take),
      .raddr(free.data),
      .rdata(meta_rdata)
  );

  // READY IN RESET
  // Every ready of the unit is gated by this register rather than by rst_n, so
  // that no path of gates runs from the reset input to an output. The ports
  // close at the first edge of reset and open one cycle after it ends.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ports_open <= 1'b0;
    end else begin
      ports_open <= 1'b1;
    end
  end

  // FREE PORT
  // A returned chain is spliced one cycle later, once its last cell and
  // cell count are read from the metadata.
  assign free.ready = ports_open;
  assign free_take  = free.valid && free.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_stage_valid  <= 1'b0;
      free_stage_handle <= '0;
    end else begin
      free_stage_valid <= free_take;
      if (free_take) begin
        free_stage_handle <= free.data;
      end
    end
  end

  assign splice_valid = free_stage_valid;
  assign splice_head = free_stage_handle;
  assign {splice_last, splice_cells} = meta_rdata;

  // READ REQUESTS
  assign req_valid[PORT_SCAN] = scan_rd.req_valid;
  assign req_valid[PORT_EGR] = egress_rd.req_valid;
  assign req_valid[PORT_HDR] = hdr_rd.req_valid;
  assign req_data[PORT_SCAN] = {scan_rd.req_cell, scan_rd.req_beat, TAG_W'(scan_rd.req_tag)};
  assign req_data[PORT_EGR] = {egress_rd.req_cell, egress_rd.req_beat, TAG_W'(egress_rd.req_tag)};
  assign req_data[PORT_HDR] = {hdr_rd.req_cell, hdr_rd.req_beat, TAG_W'(hdr_rd.req_tag)};
  assign scan_rd.req_ready = req_ready[PORT_SCAN];
  assign egress_rd.req_ready = req_ready[PORT_EGR];
  assign hdr_rd.req_ready = req_ready[PORT_HDR];

  // Ready comes from the registered count so that no grant path reaches the
  // requesters. A skid queue of four covers the bank conflicts.
  for (genvar port = 0; port < PORTS; port++) begin : g_req
    assign req_ready[port] = ports_open && (req_count[port] != REQ_CNT_W'(REQ_DEPTH));

    /* verilator lint_off PINCONNECTEMPTY */
    ndp_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(REQ_DEPTH)
    ) u_req (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (req_valid[port] && req_ready[port]),
        .in_ready (),
        .in_data  (req_data[port]),
        .out_valid(head_valid[port]),
        .out_ready(granted[port]),
        .out_data (head_data[port]),
        .count    (req_count[port])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign {head_cell[port], head_beat[port], head_tag[port]} = head_data[port];
  end

  // BANK ARBITRATION
  // The write stage has the bank first; readers share the rest round robin.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_arb
    assign bank_wr[bank] = bank_we && (bank_sel == 2'(bank));

    for (genvar port = 0; port < PORTS; port++) begin : g_req_bank
      assign bank_req[bank][port] = head_valid[port] && (head_beat[port] == 2'(bank)) &&
                                    !bank_wr[bank];
      assign port_grant[port][bank] = bank_grant[bank][port];
    end

    ndp_rr_arb #(
        .N(PORTS)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (bank_req[bank]),
        .advance(1'b1),
        .grant  (bank_grant[bank])
    );
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_granted
    assign granted[port] = |port_grant[port];
  end

  // BANKS
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_rd[bank]   = |bank_grant[bank];
      bank_en[bank]   = bank_wr[bank] || bank_rd[bank];
      bank_addr[bank] = bank_cell;
      for (int port = 0; port < PORTS; port++) begin
        if (!bank_wr[bank] && bank_grant[bank][port]) begin
          bank_addr[bank] = head_cell[port];
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    ndp_ram_sp #(
        .WIDTH(DATA_W),
        .DEPTH(CELLS)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[bank]),
        .we   (bank_wr[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  // BANK OUTPUT REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_rd_q <= '0;
    end else begin
      bank_rd_q <= bank_rd;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_hold
    always_ff @(posedge clk) begin
      if (bank_rd_q[bank]) begin
        bank_hold[bank] <= bank_rdata[bank];
      end
    end
  end

  // RESPONSE PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= '0;
      stage2_valid <= '0;
      rsp_valid    <= '0;
    end else begin
      stage1_valid <= granted;
      stage2_valid <= stage1_valid;
      rsp_valid    <= stage2_valid;
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_rsp
    always_ff @(posedge clk) begin
      if (granted[port]) begin
        stage1_bank[port] <= head_beat[port];
        stage1_tag[port]  <= head_tag[port];
      end
      if (stage1_valid[port]) begin
        stage2_bank[port] <= stage1_bank[port];
        stage2_tag[port]  <= stage1_tag[port];
        stage2_next[port] <= link_data[port];
      end
      if (stage2_valid[port]) begin
        rsp_data[port] <= bank_hold[stage2_bank[port]];
        rsp_next[port] <= stage2_next[port];
        rsp_tag[port]  <= stage2_tag[port];
      end
    end
  end

  assign scan_rd.rsp_valid   = rsp_valid[PORT_SCAN];
  assign scan_rd.rsp_data    = rsp_data[PORT_SCAN];
  assign scan_rd.rsp_next    = rsp_next[PORT_SCAN];
  assign scan_rd.rsp_tag     = rsp_tag[PORT_SCAN];
  assign egress_rd.rsp_valid = rsp_valid[PORT_EGR];
  assign egress_rd.rsp_data  = rsp_data[PORT_EGR];
  assign egress_rd.rsp_next  = rsp_next[PORT_EGR];
  assign egress_rd.rsp_tag   = rsp_tag[PORT_EGR][0];
  assign hdr_rd.rsp_valid    = rsp_valid[PORT_HDR];
  assign hdr_rd.rsp_data     = rsp_data[PORT_HDR];
  assign hdr_rd.rsp_next     = rsp_next[PORT_HDR];
  assign hdr_rd.rsp_tag      = rsp_tag[PORT_HDR][0];

  // PACKET TABLE
  // Job and next link sit in separate arrays, so each write enable acts alone.
  // A read in the cycle of a write to the same handle returns the old value.
  assign ptab.wr_ready       = ports_open;
  assign ptab.rd_ready       = ports_open;
  assign ptab_rd_take        = ptab.rd_valid && ptab.rd_ready;

  ndp_ram_1r1w #(
      .WIDTH(JOB_W),
      .DEPTH(CELLS)
  ) u_job (
      .clk  (clk),
      .we   (ptab.wr_valid && ptab.wr_ready && ptab.wr_job_en),
      .waddr(ptab.wr_handle),
      .wdata(ptab.wr_job),
      .re   (ptab_rd_take),
      .raddr(ptab.rd_handle),
      .rdata(job_rdata)
  );

  ndp_ram_1r1w #(
      .WIDTH(CELL_W),
      .DEPTH(CELLS)
  ) u_next (
      .clk  (clk),
      .we   (ptab.wr_valid && ptab.wr_ready && ptab.wr_next_en),
      .waddr(ptab.wr_handle),
      .wdata(ptab.wr_next),
      .re   (ptab_rd_take),
      .raddr(ptab.rd_handle),
      .rdata(next_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptab_rd_stage  <= 1'b0;
      ptab.rsp_valid <= 1'b0;
    end else begin
      ptab_rd_stage  <= ptab_rd_take;
      ptab.rsp_valid <= ptab_rd_stage;
    end
  end

  always_ff @(posedge clk) begin
    if (ptab_rd_stage) begin
      ptab.rsp_job  <= job_t'(job_rdata);
      ptab.rsp_next <= next_rdata;
    end
  end

endmodule
