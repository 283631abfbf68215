// Holds tracked directions back behind earlier untracked jobs of their bucket.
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

    // TICKET OF THE JOB AT THE INPUT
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

  assign arrive_gate   = (queued_count[arrive_pseudo] != decided_count[arrive_pseudo]);
  assign arrive_ticket = queued_count[arrive_pseudo];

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
  logic [      ENTRY_W:0] wake_tracked;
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
