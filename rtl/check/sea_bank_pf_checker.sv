module sea_bank_pf_checker
  import sea_pkg::*;
  import sea_pf_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned MSHRS = 8,
    parameter int unsigned FILLS = 10
) (
    input logic clk,
    input logic rst_n,

    input logic        [      7:0] reserve,
    input logic        [MSHRS-1:0] mshr_valid,
    input logic                    mshr_alloc,
    input d2h_req_op_e             mshr_alloc_op,
    input logic                    pf_issue,

    input logic                                       probe_valid,
    input logic                                       probe_ready,
    input probe_t                                     probe,
    input logic                                       answer_valid,
    input logic                                       answer_ready,
    input answer_t                                    answer,
    input logic    [                             1:0] answer_push,
    input logic    [$clog2(PROBE_ANSWER_DEPTH+1)-1:0] answer_count,

    input logic [FILLS-1:0] prefetch,
    input logic [FILLS-1:0] late_pending,
    input logic [FILLS-1:0] late_done,
    input logic [      1:0] unused_reports
);

  localparam int unsigned TAGS = 1 << $bits(probe_tag_t);
  localparam int unsigned ANSWER_DEPTH = PROBE_ANSWER_DEPTH;

  logic [$clog2(MSHRS+1)-1:0] free;
  logic [                2:0] asked_q     [TAGS];
  logic                       probe_take;
  logic                       answer_take;

  always_comb begin
    free = '0;
    for (int unsigned m = 0; m < MSHRS; m++) free = free + ($clog2(MSHRS + 1))'(!mshr_valid[m]);
  end

  // reserve and shared-only requests
  assert_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) pf_issue |-> 32'(free) > 32'(reserve));
  assert_issue_allocates :
  assert property (@(posedge clk) disable iff (!rst_n) pf_issue |-> mshr_alloc);
  assert_shared_only :
  assert property (@(posedge clk) disable iff (!rst_n) pf_issue |-> mshr_alloc_op == DREQ_RD_SHARED);

  // every answer belongs to a probe taken and not yet answered
  assign probe_take  = probe_valid && probe_ready;
  assign answer_take = answer_valid && answer_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < TAGS; t++) asked_q[t] <= '0;
    end else begin
      if (probe_take) asked_q[probe.tag] <= asked_q[probe.tag] + 1'b1;
      if (answer_take)
        asked_q[answer.tag] <= asked_q[answer.tag] - 1'b1
                                               + 3'(probe_take && probe.tag == answer.tag);
    end
  end

  assert_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) answer_take |-> asked_q[answer.tag] != '0);
  assert_answer_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid |-> answer.status inside {ANSWER_OK, ANSWER_POISON, ANSWER_DROPPED});
  assert_answer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid && !answer_ready |=> answer_valid && $stable(
      answer
  ));
  assert_probe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_valid && !probe_ready |=> probe_valid && $stable(
      probe
  ));

  // the answer queue always has room for what arrives
  assert_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(answer_count) + 32'(answer_push[0]) + 32'(answer_push[1]) <= ANSWER_DEPTH
                                                                       + 32'(answer_take));

  // late counts: only prefetch entries wait for one, and one entry settles a cycle
  assert_late_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n) (late_pending & ~prefetch) == '0);
  assert_late_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(late_done));

  // no unused report is lost: at most one waits for the next cycle
  assert_unused_carry :
  assert property (@(posedge clk) disable iff (!rst_n) unused_reports <= 2'd2);

endmodule
