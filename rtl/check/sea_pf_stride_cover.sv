module sea_pf_stride_cover
  import sea_pf_pkg::*;
#(
    parameter int unsigned ENGINES = 16
) (
    input logic          clk,
    input logic          rst_n,
    input engine_state_e state[ENGINES]
);

  engine_state_e       last     [ENGINES];
  logic          [8:0] in_state;
  logic                rebase;
  logic                demoted;

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENGINES; e++) last[e] <= state[e];
  end

  always_comb begin
    in_state = '0;
    rebase   = 1'b0;
    demoted  = 1'b0;
    for (int unsigned e = 0; e < ENGINES; e++) begin
      if (state[e] <= ENGINE_HC6) in_state[state[e]] = 1'b1;
      if (last[e] == ENGINE_AFD && state[e] == ENGINE_HC1) rebase = 1'b1;
      if (last[e] inside {ENGINE_HC2, ENGINE_HC4, ENGINE_HC6} && state[e] < last[e]
          && state[e] != ENGINE_OFF) begin
        demoted = 1'b1;
      end
    end
  end

  // every confidence state, the affinity rebase and a lowered confidence
  c_engine_sd :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[ENGINE_SD]);
  c_engine_tc :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[ENGINE_TC]);
  c_engine_afd :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[ENGINE_AFD]);
  c_engine_lc1 :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[ENGINE_LC1]);
  c_engine_hc1 :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[ENGINE_HC1]);
  c_engine_hc2 :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[ENGINE_HC2]);
  c_engine_hc4 :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[ENGINE_HC4]);
  c_engine_hc6 :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[ENGINE_HC6]);
  c_engine_affinity_rebase :
  cover property (@(posedge clk) disable iff (!rst_n) rebase);
  c_engine_confidence_lowered :
  cover property (@(posedge clk) disable iff (!rst_n) demoted);

endmodule
