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

    output logic     s0_valid,
    output pipe_op_t s0_op
);

  logic       issue;
  logic       port_ready;
  logic       priority_ready;
  logic       port_turn;
  logic [1:0] run_q;

  typedef enum logic [2:0] {
    PICK_NONE    = 3'd0,
    PICK_PORT    = 3'd1,
    PICK_RETRY   = 3'd2,
    PICK_RELEASE = 3'd3,
    PICK_SNOOP   = 3'd4,
    PICK_RING    = 3'd5,
    PICK_REENTRY = 3'd6,
    PICK_SCRUB   = 3'd7
  } pick_e;

  pick_e pick;

  assign issue = enable && s1_free && !hold;
  assign port_ready = port_valid && port_room;

  assign priority_ready = (snoop_room && (retry_valid || release_valid || snoop_valid))
                          || (port_room && ((ring_valid && !ring_blocked) || reentry_valid))
                          || scrub_valid;

  // snoops, replays and scrubs take at most three slots in four while a port request waits
  assign port_turn = port_ready && (!priority_ready || run_q == 2'd3);

  // the choice does not wait for the pipeline; only the take does, so the op fields are off
  // the stall path
  always_comb begin
    pick = PICK_NONE;
    if (port_turn) pick = PICK_PORT;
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

  always_ff @(posedge clk) begin
    if (!rst_n) run_q <= '0;
    else if (issue) begin
      if (port_take || !port_ready) run_q <= '0;
      else if (run_q != 2'd3) run_q <= run_q + 1'b1;
    end
  end

  assign s0_valid = issue && pick != PICK_NONE;

  always_comb begin
    s0_op = '0;
    unique case (pick)
      PICK_RETRY, PICK_RELEASE, PICK_SNOOP: begin
        s0_op.kind = OP_SNOOP;
        s0_op.snp = pick == PICK_RETRY ? retry_snoop
                                       : (pick == PICK_RELEASE ? release_snoop : snoop);
        s0_op.req.line = s0_op.snp.line;
      end
      PICK_RING: begin
        s0_op.kind       = OP_PORT;
        s0_op.source     = SRC_REPLAY;
        s0_op.wait_index = ring_index;
        s0_op.req        = ring_req;
        s0_op.ue_retried = ring_retried;
      end
      PICK_REENTRY: begin
        s0_op.kind       = OP_PORT;
        s0_op.source     = SRC_REENTRY;
        s0_op.wait_index = reentry_index;
        s0_op.origin     = reentry_origin;
        s0_op.req        = reentry_req;
        s0_op.ue_retried = reentry_retried;
      end
      PICK_SCRUB: begin
        s0_op.kind      = OP_SCRUB;
        s0_op.req.line  = scrub.line;
        s0_op.scrub_way = scrub.way;
      end
      default: begin
        s0_op.kind       = OP_PORT;
        s0_op.source     = SRC_FRESH;
        s0_op.wait_index = port_index;
        s0_op.req        = port_req;
      end
    endcase
  end

endmodule
