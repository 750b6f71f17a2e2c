module sea_maint_arb_checker
  import sea_pkg::*;
#(
    parameter int unsigned INPUTS = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic [INPUTS-1:0] request,
    input logic [INPUTS-1:0] grant
);

  localparam logic [INPUTS-1:0] MAINT_INPUT = INPUTS'(1) << OP_SRC_MAINT;

  // flip operations go ahead of maintenance
  a_flip_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (request & ~MAINT_INPUT) != '0 |-> (grant & MAINT_INPUT) == '0);

endmodule
