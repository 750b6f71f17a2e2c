module sea_maint_cover
  import sea_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      go,
    input logic      accept,
    input maint_op_e go_op,
    input logic      go_setway
);

  // each operation by range and by set and way, and a refused command
  c_maint_clean_range :
  cover property (@(posedge clk) disable iff (!rst_n) accept && go_op == MAINT_CLEAN && !go_setway);
  c_maint_inv_range :
  cover property (@(posedge clk) disable iff (!rst_n) accept && go_op == MAINT_INV && !go_setway);
  c_maint_clean_inv_range :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept && go_op == MAINT_CLEAN_INV && !go_setway);
  c_maint_clean_setway :
  cover property (@(posedge clk) disable iff (!rst_n) accept && go_op == MAINT_CLEAN && go_setway);
  c_maint_inv_setway :
  cover property (@(posedge clk) disable iff (!rst_n) accept && go_op == MAINT_INV && go_setway);
  c_maint_clean_inv_setway :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept && go_op == MAINT_CLEAN_INV && go_setway);
  c_maint_refused :
  cover property (@(posedge clk) disable iff (!rst_n) go && !accept);

endmodule
