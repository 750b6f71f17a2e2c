module sea_bias_held_checker
(
    input logic clk,
    input logic rst_n,

    input logic             s3_act,
    input logic             line_op,
    input logic             op_from_maint,
    input logic             owner_found,
    input logic             owner_victim,
    input logic             owner_held,
    input logic             hit
);

  // A miss that a mark holds has no copy in the tag array. An upgrade writes its way invalid
  // in the pass that allocates it, so a flip's flush of the line finds the fill entry and
  // passes it rather than waiting for the flip. An op right behind the upgrade still shows the
  // old hit while it holds in s3 for that write, so only the cycle s3 acts is checked.
  held_miss_not_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_act && line_op && !op_from_maint && owner_found && !owner_victim && owner_held |->
      !hit);

endmodule
