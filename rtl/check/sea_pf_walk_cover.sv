module sea_pf_walk_cover (
    input logic clk,
    input logic rst_n,

    input logic active,
    input logic start,
    input logic idle_out,
    input logic done,
    input logic overflow
);

  // the ways a walk ends
  c_walk_idle_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) active && !start && idle_out);
  c_walk_done :
  cover property (@(posedge clk) disable iff (!rst_n) active && !start && done);
  c_walk_replaced_by_new_hint :
  cover property (@(posedge clk) disable iff (!rst_n) active && start);
  c_walk_frontier_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow);

endmodule
