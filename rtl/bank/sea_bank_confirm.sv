module sea_bank_confirm
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned BANK_INDEX = 0,
    parameter  int unsigned FILLS      = 10,
    parameter  int unsigned MSHRS      = 8,
    parameter  bit          DEVICE_MEM = 1'b0,
    localparam int unsigned WQ_COUNT_W = $clog2(WRITE_QUEUE_DEPTH + 1)
) (
    // the s3 op and what s2 registered for it
    // verilator lint_off UNUSEDSIGNAL
    // only the kind, source, line, opcode, source field and snoop of the op are read
    input pipe_op_t                        s3_op,
    // verilator lint_on UNUSEDSIGNAL
    input logic                            s3_hit,
    input owner_t                          s3_owner,
    input logic                            s3_owner_stale,
    input logic                            s3_held_line,
    input logic                            s3_fill_snoop_found,
    // verilator lint_off UNUSEDSIGNAL
    // sized for the largest configuration
    input logic     [      FILL_IDX_W-1:0] s3_fill_snoop_index,
    // verilator lint_on UNUSEDSIGNAL
    input logic                            s3_victim_snoop_found,
    input logic     [    VICTIM_IDX_W-1:0] s3_victim_snoop_index,
    input logic     [           FILLS-1:0] s3_fill_seen,
    input logic     [           FILLS-1:0] s3_fill_seen_draining,
    input logic     [           FILLS-1:0] s3_fill_seen_settled,
    input logic     [VICTIMS_PER_BANK-1:0] s3_victim_seen,
    input logic     [VICTIMS_PER_BANK-1:0] s3_victim_seen_draining,
    input logic     [VICTIMS_PER_BANK-1:0] s3_victim_seen_acked,

    // a replay of the line behind s3 or in the ring
    input logic ring_match,

    // live entry flags
    input logic [           FILLS-1:0]                 fill_valid,
    input logic [           FILLS-1:0]                 fill_draining,
    input logic [           FILLS-1:0]                 fill_settled,
    input logic [           FILLS-1:0]                 fill_retried,
    input logic [VICTIMS_PER_BANK-1:0]                 victim_valid,
    input logic [VICTIMS_PER_BANK-1:0]                 victim_draining,
    input logic [VICTIMS_PER_BANK-1:0]                 victim_acked,
    input logic [           MSHRS-1:0]                 mshr_valid,
    input logic [           MSHRS-1:0][MSHR_GEN_W-1:0] mshr_gen,
    input logic [           MSHRS-1:0]                 mshr_sent,
    input logic [           MSHRS-1:0]                 mshr_granted,
    input logic [           MSHRS-1:0][FILL_IDX_W-1:0] mshr_fill,

    // data stages and the write queue
    input logic      [           2:0] stage_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the data operation of a stage is read
    input data_cmd_t [           2:0] stage_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [WQ_COUNT_W-1:0] queue_count,
    input logic                       copy_busy,

    // d build: fill entries whose miss a flip's mark holds unsent or that wait for the home, and
    // the flip contexts whose flush passes misses that wait for the home
    input logic [                        FILLS-1:0] fill_held,
    input logic [                        FILLS-1:0] fill_home_sent,
    input logic [sea_devmem_pkg::FLIP_CONTEXTS-1:0] flip_pass_home,

    output logic                  owner_changed,
    output logic                  fill_snoop_found,
    output logic                  victim_found,
    output logic                  held,
    output logic [FILL_IDX_W-1:0] held_fill,
    output logic                  order_blocked,
    output logic                  flip_passes,
    output logic                  rmw_room,
    output logic                  upgrade_busy
);

  localparam int unsigned MSHR_INDEX_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;
  localparam int unsigned FILL_W = $clog2(FILLS);

  logic                    line_op;
  logic                    flip_context_pass_home;
  logic                    flip_op;
  logic [             2:0] rmw_in_flight;
  logic [MSHR_INDEX_W-1:0] held_mshr;

  assign line_op = s3_op.kind == OP_PORT && is_line_op(s3_op.req.op);

  // the owner chosen in s2 stands while every entry s2 matched keeps the flags s2 saw; an
  // entry that freed, began draining, installed or was acknowledged since replays the op
  assign owner_changed = s3_owner_stale
                         || (s3_fill_seen & ~fill_valid) != '0
                         || (s3_fill_seen & fill_draining) != s3_fill_seen_draining
                         || (s3_fill_seen & fill_settled) != s3_fill_seen_settled
                         || (s3_victim_seen & ~victim_valid) != '0
                         || (s3_victim_seen & victim_draining) != s3_victim_seen_draining
                         || (s3_victim_seen & victim_acked) != s3_victim_seen_acked;

  // a line has one fill entry that has not installed and one victim entry that is not
  // acknowledged, so the snoop's entry only needs its live flags
  assign fill_snoop_found = s3_fill_snoop_found && fill_valid[s3_fill_snoop_index[FILL_W-1:0]]
                            && !fill_settled[s3_fill_snoop_index[FILL_W-1:0]];
  assign victim_found = s3_victim_snoop_found && victim_valid[s3_victim_snoop_index]
                        && !victim_acked[s3_victim_snoop_index];

  // a flip's flush passes a miss that the flip's mark holds unsent, which would otherwise wait
  // for the flip. it waits for a device memory read already sent. a flush to host bias, and the
  // first flush of a failed page to device bias, also pass a miss already sent to the home,
  // whose grant may need a HostRd parked until the flush ends. the line then arrives under host
  // bias, where the page is going or is flushed again
  assign flip_context_pass_home = op_src_e'(s3_op.req.port[1:0]) == OP_SRC_FLIP_HOST
                                  ? flip_pass_home[sea_devmem_pkg::CONTEXT_HOST]
                                  : flip_pass_home[sea_devmem_pkg::CONTEXT_SW];
  assign flip_passes = DEVICE_MEM && line_op && !s3_owner.victim
                       && op_src_e'(s3_op.req.port[1:0]) != OP_SRC_MAINT && !s3_hit
                       && (fill_held[s3_owner.index[FILL_W-1:0]]
                           || (flip_context_pass_home
                               && fill_home_sent[s3_owner.index[FILL_W-1:0]]));

  // a read-modify-write or scrub needs room in the write queue for its second pass
  always_comb begin
    rmw_in_flight = '0;
    for (int unsigned s = 0; s < 3; s++) begin
      if (stage_valid[s] && stage_cmd[s].dop inside {DOP_RMW, DOP_SCRUB}) begin
        rmw_in_flight = rmw_in_flight + 1'b1;
      end
    end
  end

  assign rmw_room = (WQ_COUNT_W + 1)'(queue_count) + (WQ_COUNT_W + 1)'(rmw_in_flight)
                    < (WQ_COUNT_W + 1)'(WRITE_QUEUE_DEPTH);

  // a fresh op never passes a replay of its line
  // a flip's operation is not held behind requests of its line waiting to replay: they may wait
  // for an MSHR that only the end of the flip frees, and they are performed after the flip
  assign flip_op = DEVICE_MEM && line_op && op_src_e'(s3_op.req.port[1:0]) != OP_SRC_MAINT;
  assign order_blocked = s3_op.source == SRC_FRESH && !flip_op && ring_match;

  // grant pending snoop waits in the named mshr only while that request is unanswered
  always_comb begin
    held_mshr = s3_op.snp.grant_tag.index[MSHR_INDEX_W-1:0];
    held = s3_op.snp.grant_pending && !s3_op.snp.grant_tag.victim
           && s3_op.snp.grant_tag.bank == BANK_IDX_W'(BANK_INDEX)
           && 32'(s3_op.snp.grant_tag.index) < MSHRS
           && s3_held_line && mshr_valid[held_mshr]
           && mshr_gen[held_mshr] == s3_op.snp.grant_tag.gen
           && mshr_sent[held_mshr] && !mshr_granted[held_mshr]
           && !fill_retried[mshr_fill[held_mshr][FILL_W-1:0]];
    held_fill = mshr_fill[held_mshr];
  end

  // an upgrade's shared copy goes to the fill buffer; one copy at a time is in flight
  always_comb begin
    upgrade_busy = copy_busy;
    for (int unsigned s = 0; s < 3; s++) begin
      if (stage_valid[s] && stage_cmd[s].dop == DOP_UPGRADE) upgrade_busy = 1'b1;
    end
  end

endmodule
