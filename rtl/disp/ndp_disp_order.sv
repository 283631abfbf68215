// Holds freshly filled entries back behind earlier untracked jobs of their bucket.
module ndp_disp_order
  import ndp_pkg::*;
  import ndp_disp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // QUEUE OPERATION TAKEN
    input logic             op_valid,
    input qop_e             op,
    input logic [DIR_W-1:0] op_dir,

    // ENTRY FILLED IN THE FLOW UNIT
    input logic               fill_valid,
    input logic [ENTRY_W-1:0] fill_entry,

    // TICKET OF THE JOB AT THE INPUT
    input  logic                arrive_take,    // tracked job enqueued
    input  logic [ ENTRY_W-1:0] arrive_entry,
    input  logic [PSEUDO_W-1:0] arrive_pseudo,
    output logic                arrive_gate,
    output logic [TICKET_W-1:0] arrive_ticket,
    output logic                room,           // every wait FIFO can take an ENQ in flight

    // DIRECTION TO WAIT
    input logic                 wait_push,
    input logic  [PSEUDO_W-1:0] wait_pseudo,
    input wait_t                wait_entry,

    // WAKE REQUEST
    output logic             wake_valid,
    output logic [DIR_W-1:0] wake_dir,
    input  logic             wake_grant
);

  localparam int WAIT_COUNT_W = $clog2(WAIT_DEPTH + 1);
  localparam int WAIT_LIMIT = WAIT_DEPTH - 4;  // room for three in the queue pipeline

  // UNTRACKED JOB COUNTS
  // Jobs queued, jobs dequeued, and jobs dequeued before the pseudo-direction
  // was last released. Released jobs have their verdicts in the verdict FIFO.
  logic [PSEUDO_DIRS-1:0][TICKET_W-1:0] queued_count;
  logic [PSEUDO_DIRS-1:0][TICKET_W-1:0] taken_count;
  logic [PSEUDO_DIRS-1:0][TICKET_W-1:0] decided_count;
  logic [   PSEUDO_W-1:0]               op_pseudo;

  // Pseudo-directions follow the tracked ones, whose count is a power of two.
  assign op_pseudo = op_dir[PSEUDO_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_count  <= '0;
      taken_count   <= '0;
      decided_count <= '0;
    end else if (op_valid && is_pseudo(op_dir)) begin
      unique case (op)
        QOP_ENQ: begin
          queued_count[op_pseudo] <= queued_count[op_pseudo] + TICKET_W'(1);
        end
        QOP_DEQ: begin
          taken_count[op_pseudo] <= taken_count[op_pseudo] + TICKET_W'(1);
        end
        QOP_REL: begin
          decided_count[op_pseudo] <= taken_count[op_pseudo];
        end
        default: begin
        end
      endcase
    end
  end

  // FRESH ENTRIES
  // Only a flow just installed can have untracked jobs of its own in
  // flight, so only its entry waits. The bit clears when a job of the entry
  // finds nothing undecided on arrival or passes its wait, since no untracked
  // job of a cached flow can follow. A fill never meets a clear of its own
  // entry (the entry is unpinned at a fill), but the fill wins anyway.
  logic [CACHE_ENTRIES-1:0] fresh;
  logic                     fill_q;
  logic [      ENTRY_W-1:0] fill_entry_q;
  logic                     undecided_any;
  logic                     clear_valid;
  logic [      ENTRY_W-1:0] clear_entry;
  logic                     wake_take;
  logic [        ENTRY_W:0] wake_tracked;

  // The report crosses from the flow unit, so it is registered once here. It
  // still lands long before the entry's first job, which has the record
  // store and ndp_tcp to pass.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
    end else begin
      fill_q <= fill_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      fill_entry_q <= fill_entry;
    end
  end

  assign undecided_any = (queued_count[arrive_pseudo] != decided_count[arrive_pseudo]);
  assign arrive_gate   = fresh[arrive_entry] && undecided_any;
  assign arrive_ticket = queued_count[arrive_pseudo];

  // Wakes and enqueues are never granted in one cycle, so they share a port.
  assign wake_take     = wake_valid && wake_grant;
  assign clear_valid   = (arrive_take && !undecided_any) || wake_take;
  assign clear_entry   = arrive_take ? arrive_entry : wake_tracked[ENTRY_W:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh <= '0;
    end else begin
      if (clear_valid) begin
        fresh[clear_entry] <= 1'b0;
      end
      if (fill_q) begin
        fresh[fill_entry_q] <= 1'b1;
      end
    end
  end

  // WAIT FIFOS
  // Tickets rise along each FIFO, so only its head is compared. A head has
  // passed when no more jobs are undecided than were queued after its ticket.
  logic  [PSEUDO_DIRS-1:0]                   wait_valid;
  logic  [PSEUDO_DIRS-1:0]                   wait_pop;
  wait_t [PSEUDO_DIRS-1:0]                   wait_head;
  logic  [PSEUDO_DIRS-1:0][WAIT_COUNT_W-1:0] wait_count;
  logic  [PSEUDO_DIRS-1:0]                   wait_room;
  logic  [PSEUDO_DIRS-1:0]                   passed;
  logic  [PSEUDO_DIRS-1:0][       ENTRY_W:0] passed_dir;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [PSEUDO_DIRS-1:0]                   wait_in_ready;  // room kept at the input, checked
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < PSEUDO_DIRS; p++) begin : g_wait
    logic [TICKET_W-1:0] after_ticket;
    logic [TICKET_W-1:0] undecided;

    ndp_fifo #(
        .WIDTH($bits(wait_t)),
        .DEPTH(WAIT_DEPTH)
    ) u_wait_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (wait_push && (wait_pseudo == PSEUDO_W'(p))),
        .in_ready (wait_in_ready[p]),
        .in_data  (wait_entry),
        .out_valid(wait_valid[p]),
        .out_ready(wait_pop[p]),
        .out_data (wait_head[p]),
        .count    (wait_count[p])
    );

    assign after_ticket  = queued_count[p] - wait_head[p].ticket;
    assign undecided     = queued_count[p] - decided_count[p];
    assign passed[p]     = wait_valid[p] && (after_ticket >= undecided);
    assign passed_dir[p] = wait_head[p].dir_index;
    assign wait_room[p]  = (wait_count[p] <= WAIT_COUNT_W'(WAIT_LIMIT));
  end

  assign room = &wait_room;

  // A head found passed is offered a cycle later. Its own pop clears the
  // flag, so the next head is compared before it is offered.
  logic [PSEUDO_DIRS-1:0] passed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      passed_q <= passed & ~wait_pop;
    end
  end

  // WAKE PICK
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   PSEUDO_W-1:0] wake_pseudo;
  logic [PSEUDO_DIRS-1:0] wake_done;
  logic                   wake_tag_valid;  // wakes take no response
  /* verilator lint_on UNUSEDSIGNAL */

  ndp_disp_pick #(
      .N     (PSEUDO_DIRS),
      .SLOT_W(PSEUDO_W),
      .WIDTH (ENTRY_W + 1)
  ) u_wake_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (passed_q),
      .req_data (passed_dir),
      .space    (1'b1),
      .out_ready(wake_grant),
      .grant    (wait_pop),
      .out_valid(wake_valid),
      .out_data (wake_tracked),
      .out_slot (wake_pseudo),
      .rsp_valid(1'b0),
      .done     (wake_done),
      .tag_valid(wake_tag_valid)
  );

  assign wake_dir = DIR_W'(wake_tracked);

endmodule
