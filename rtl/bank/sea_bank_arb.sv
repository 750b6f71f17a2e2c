module sea_bank_arb
  import sea_pkg::*;
  import sea_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic enable,
    input logic s1_free,
    input logic kill,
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
    input  bank_req_t                  ring_req,
    input  logic                       ring_retried,
    output logic                       ring_take,

    input  logic                       reentry_valid,
    input  owner_t                     reentry_origin,
    input  logic      [WAIT_IDX_W-1:0] reentry_index,
    input  bank_req_t                  reentry_req,
    input  logic                       reentry_retried,
    output logic                       reentry_take,

    input  logic   scrub_valid,
    input  scrub_t scrub,
    output logic   scrub_take,

    input  logic                       port_valid,
    input  bank_req_t                  port_req,
    input  logic                       wait_available,
    input  logic      [WAIT_IDX_W-1:0] wait_index,
    output logic                       port_take,

    output logic     s0_valid,
    output bank_op_t s0_op
);

  logic       issue;
  logic       port_ready;
  logic       priority_ready;
  logic       port_turn;
  logic [1:0] run_q;

  assign issue = enable && s1_free && !kill;
  assign port_ready = port_valid && port_room && wait_available;

  assign priority_ready = (snoop_room && (retry_valid || release_valid || snoop_valid))
                          || (port_room && ((ring_valid && !ring_blocked) || reentry_valid))
                          || scrub_valid;

  // snoops, replays and scrubs take at most three slots in four while a port request waits
  assign port_turn = port_ready && (!priority_ready || run_q == 2'd3);

  always_comb begin
    retry_take   = 1'b0;
    release_take = 1'b0;
    snoop_take   = 1'b0;
    ring_take    = 1'b0;
    reentry_take = 1'b0;
    scrub_take   = 1'b0;
    port_take    = 1'b0;
    if (issue) begin
      if (port_turn) port_take = 1'b1;
      else if (snoop_room && retry_valid) retry_take = 1'b1;
      else if (snoop_room && release_valid) release_take = 1'b1;
      else if (snoop_room && snoop_valid) snoop_take = 1'b1;
      else if (port_room && ring_valid && !ring_blocked) ring_take = 1'b1;
      else if (port_room && reentry_valid) reentry_take = 1'b1;
      else if (scrub_valid) scrub_take = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) run_q <= '0;
    else if (issue) begin
      if (port_take || !port_ready) run_q <= '0;
      else if (run_q != 2'd3) run_q <= run_q + 1'b1;
    end
  end

  assign s0_valid = retry_take || release_take || snoop_take || ring_take || reentry_take
                    || scrub_take || port_take;

  always_comb begin
    s0_op = '0;
    if (retry_take || release_take || snoop_take) begin
      s0_op.kind     = OP_SNOOP;
      s0_op.snp      = retry_take ? retry_snoop : (release_take ? release_snoop : snoop);
      s0_op.req.line = s0_op.snp.line;
    end else if (ring_take) begin
      s0_op.kind       = OP_PORT;
      s0_op.source     = SRC_REPLAY;
      s0_op.wait_index = ring_index;
      s0_op.req        = ring_req;
      s0_op.ue_retried = ring_retried;
    end else if (reentry_take) begin
      s0_op.kind       = OP_PORT;
      s0_op.source     = SRC_REENTRY;
      s0_op.wait_index = reentry_index;
      s0_op.origin     = reentry_origin;
      s0_op.req        = reentry_req;
      s0_op.ue_retried = reentry_retried;
    end else if (scrub_take) begin
      s0_op.kind      = OP_SCRUB;
      s0_op.req.line  = scrub.line;
      s0_op.scrub_way = scrub.way;
    end else begin
      s0_op.kind       = OP_PORT;
      s0_op.source     = SRC_FRESH;
      s0_op.wait_index = wait_index;
      s0_op.req        = port_req;
    end
  end

endmodule
