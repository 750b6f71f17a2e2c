module sea_bank_arb
  import sea_pkg::*;
  import sea_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic enable,
    input logic s1_free,
    // the cycle after a kill
    input logic hold,
    input logic port_room,
    input logic snoop_room,

    input  logic     retry_valid,
    input  h2d_snp_t retry_snoop,
    output logic     retry_take,
    input  logic     release_valid,
    input  h2d_snp_t release_snoop,
    output logic     release_take,
    input  logic     snoop_valid,
    input  h2d_snp_t snoop,
    output logic     snoop_take,

    input  logic                       ring_valid,
    input  logic                       ring_blocked,
    input  logic      [WAIT_IDX_W-1:0] ring_index,
    input  pipe_req_t                  ring_req,
    input  logic                       ring_retried,
    output logic                       ring_take,

    input  logic                       reentry_valid,
    input  owner_t                     reentry_origin,
    input  logic      [WAIT_IDX_W-1:0] reentry_index,
    input  pipe_req_t                  reentry_req,
    input  logic                       reentry_retried,
    output logic                       reentry_take,

    input  logic   scrub_valid,
    input  scrub_t scrub,
    output logic   scrub_take,

    input  logic                       port_valid,
    input  pipe_req_t                  port_req,
    input  logic      [WAIT_IDX_W-1:0] port_index,
    output logic                       port_take,

    input  logic     line_op_valid,
    input  pipe_op_t line_op,
    output logic     line_op_take,

    // the op offered to s1: the held one first, else this cycle's pick
    output logic     ring_picked,
    output logic     s0_valid,
    output pipe_op_t s0_op,
    output logic     held_valid,
    output pipe_op_t held_op,
    output logic     held_port,
    output logic     held_snoop
);

  logic       issue;
  logic       port_ready;
  logic       other_ready;
  logic       priority_ready;
  logic       port_turn;
  logic [1:0] run_q;

  typedef enum logic [3:0] {
    PICK_NONE    = 4'd0,
    PICK_PORT    = 4'd1,
    PICK_RETRY   = 4'd2,
    PICK_RELEASE = 4'd3,
    PICK_SNOOP   = 4'd4,
    PICK_RING    = 4'd5,
    PICK_REENTRY = 4'd6,
    PICK_SCRUB   = 4'd7,
    PICK_LINE_OP = 4'd8
  } pick_e;

  pick_e    pick;

  // a pick leaves its queue whenever the hold register is empty, so no queue pointer waits on
  // s3's stall; a pick that s1 cannot take waits in the hold register
  logic     held_valid_q;
  pipe_op_t held_q;
  logic     pick_valid;
  pipe_op_t pick_op;

  assign issue = enable && !held_valid_q && !hold;
  assign port_ready = port_valid && port_room;
  assign other_ready = port_ready || line_op_valid;

  assign priority_ready = (snoop_room && (retry_valid || release_valid || snoop_valid))
                          || (port_room && ((ring_valid && !ring_blocked) || reentry_valid))
                          || scrub_valid;

  // snoops, replays and scrubs take at most three slots in four while a port request or a line
  // operation waits, and the operation goes first in the slot they leave
  assign port_turn = other_ready && (!priority_ready || run_q == 2'd3);

  // the choice does not wait for the pipeline; only the take does, so the op fields are off
  // the stall path
  always_comb begin
    pick = PICK_NONE;
    if (port_turn) pick = line_op_valid ? PICK_LINE_OP : PICK_PORT;
    else if (snoop_room && retry_valid) pick = PICK_RETRY;
    else if (snoop_room && release_valid) pick = PICK_RELEASE;
    else if (snoop_room && snoop_valid) pick = PICK_SNOOP;
    else if (port_room && ring_valid && !ring_blocked) pick = PICK_RING;
    else if (port_room && reentry_valid) pick = PICK_REENTRY;
    else if (scrub_valid) pick = PICK_SCRUB;
  end

  assign port_take    = issue && pick == PICK_PORT;
  assign retry_take   = issue && pick == PICK_RETRY;
  assign release_take = issue && pick == PICK_RELEASE;
  assign snoop_take   = issue && pick == PICK_SNOOP;
  assign ring_take    = issue && pick == PICK_RING;
  assign reentry_take = issue && pick == PICK_REENTRY;
  assign scrub_take   = issue && pick == PICK_SCRUB;
  assign line_op_take = issue && pick == PICK_LINE_OP;

  always_ff @(posedge clk) begin
    if (!rst_n) run_q <= '0;
    else if (issue) begin
      if (port_take || line_op_take || !other_ready) run_q <= '0;
      else if (run_q != 2'd3) run_q <= run_q + 1'b1;
    end
  end

  assign pick_valid  = issue && pick != PICK_NONE;
  assign ring_picked = pick == PICK_RING;

  always_ff @(posedge clk) begin
    if (!rst_n) held_valid_q <= 1'b0;
    else if (held_valid_q) held_valid_q <= !s1_free;
    else held_valid_q <= pick_valid && !s1_free;
  end

  always_ff @(posedge clk) begin
    if (!held_valid_q) held_q <= pick_op;
  end

  assign s0_valid   = held_valid_q || pick_valid;
  assign s0_op      = held_valid_q ? held_q : pick_op;
  assign held_valid = held_valid_q;
  assign held_op    = held_q;
  assign held_port  = held_valid_q && held_q.kind == OP_PORT;
  assign held_snoop = held_valid_q && held_q.kind == OP_SNOOP;

  always_comb begin
    pick_op = '0;
    unique case (pick)
      PICK_RETRY, PICK_RELEASE, PICK_SNOOP: begin
        pick_op.kind = OP_SNOOP;
        pick_op.snp = pick == PICK_RETRY ? retry_snoop
                                       : (pick == PICK_RELEASE ? release_snoop : snoop);
        pick_op.req.line = pick_op.snp.line;
      end
      PICK_RING: begin
        pick_op.kind       = OP_PORT;
        pick_op.source     = SRC_REPLAY;
        pick_op.wait_index = ring_index;
        pick_op.req        = ring_req;
        pick_op.ue_retried = ring_retried;
      end
      PICK_REENTRY: begin
        pick_op.kind       = OP_PORT;
        pick_op.source     = SRC_REENTRY;
        pick_op.wait_index = reentry_index;
        pick_op.origin     = reentry_origin;
        pick_op.req        = reentry_req;
        pick_op.ue_retried = reentry_retried;
      end
      PICK_SCRUB: begin
        pick_op.kind      = OP_SCRUB;
        pick_op.req.line  = scrub.line;
        pick_op.scrub_way = scrub.way;
      end
      PICK_LINE_OP: pick_op = line_op;
      default: begin
        pick_op.kind       = OP_PORT;
        pick_op.source     = SRC_FRESH;
        pick_op.wait_index = port_index;
        pick_op.req        = port_req;
      end
    endcase
  end

endmodule
