module sea_pf_stride_checker
  import sea_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter int unsigned BANKS   = 4,
    parameter int unsigned ENGINES = 16
) (
    input logic                            clk,
    input logic                            rst_n,
    input engine_state_e                   engine_state [ENGINES],
    input logic          [STREAM_ID_W-1:0] engine_stream[ENGINES],
    input logic          [    AHEAD_W-1:0] ahead        [ENGINES],
    input logic          [      BANKS-1:0] pf_valid,
    input logic          [      BANKS-1:0] pf_ready,
    input pf_req_t                         pf_req       [  BANKS]
);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) engine_state[e] <= ENGINE_HC6);

    ahead_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) ahead[e] <= AHEAD_W'(6));

    for (genvar o = e + 1; o < ENGINES; o++) begin : g_other
      stream_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          engine_state[e] != ENGINE_OFF && engine_state[o] != ENGINE_OFF
          |-> engine_stream[e] != engine_stream[o]);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    pf_req_t req;
    pf_req_t req_before;

    assign req = pf_req[b];

    always_ff @(posedge clk) begin
      req_before <= req;
    end

    valid_held :
    assert property (@(posedge clk) disable iff (!rst_n) pf_valid[b] && !pf_ready[b] |=> pf_valid[b]);

    payload_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        pf_valid[b] && !pf_ready[b] |=> req == req_before);

    if (BANKS > 1) begin : g_banked
      bank_matches :
      assert property (@(posedge clk) disable iff (!rst_n) pf_valid[b] |-> req.line[$clog2(
          BANKS
      )-1:0] == $clog2(
          BANKS
      )'(b));
    end

    source_stride :
    assert property (@(posedge clk) disable iff (!rst_n)
        pf_valid[b] |-> req.source == PF_SRC_STRIDE);
  end

endmodule
