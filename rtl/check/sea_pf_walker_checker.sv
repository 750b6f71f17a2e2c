module sea_pf_walker_checker
  import sea_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter int unsigned PORTS   = 4,
    parameter int unsigned BANKS   = 4,
    parameter int unsigned WALKERS = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic    [           PORTS-1:0] hint_valid,
    input logic    [           PORTS-1:0] hint_ready,
    input logic    [           BANKS-1:0] probe_valid,
    input logic    [           BANKS-1:0] probe_ready,
    input probe_t                         probe         [  BANKS],
    input logic    [           BANKS-1:0] pf_valid,
    input logic    [           BANKS-1:0] pf_ready,
    input pf_req_t                        pf_req        [  BANKS],
    input logic                           pf_push,
    input logic                           pf_push_ready,
    input logic    [         WALKERS-1:0] walker_active,
    input logic    [FRONTIER_COUNT_W-1:0] frontier_count[WALKERS]
);

  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    hint_ready_granted :
    assert property (@(posedge clk) disable iff (!rst_n) hint_ready[p] |-> hint_valid[p]);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    probe_t  probe_now;
    probe_t  probe_before;
    pf_req_t pf_now;
    pf_req_t pf_before;

    assign probe_now = probe[b];
    assign pf_now = pf_req[b];

    always_ff @(posedge clk) begin
      probe_before <= probe_now;
      pf_before    <= pf_now;
    end

    probe_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_valid[b] && !probe_ready[b] |=> probe_valid[b]);

    probe_payload_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_valid[b] && !probe_ready[b] |=> probe_now == probe_before);

    pf_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        pf_valid[b] && !pf_ready[b] |=> pf_valid[b]);

    pf_payload_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        pf_valid[b] && !pf_ready[b] |=> pf_now == pf_before);

    pf_source_walker :
    assert property (@(posedge clk) disable iff (!rst_n)
        pf_valid[b] |-> pf_now.source == PF_SRC_WALKER);

    if (BANKS > 1) begin : g_banked
      probe_bank_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
          probe_valid[b] |-> probe_now.line[BANK_W-1:0] == BANK_W'(b));

      pf_bank_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
          pf_valid[b] |-> pf_now.line[BANK_W-1:0] == BANK_W'(b));
    end
  end

  prefetch_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) pf_push |-> pf_push_ready);

  for (genvar w = 0; w < WALKERS; w++) begin : g_walker
    frontier_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        frontier_count[w] <= FRONTIER_COUNT_W'(FRONTIER_DEPTH));

    idle_frontier_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        !walker_active[w] |=> frontier_count[w] == '0);
  end

endmodule
