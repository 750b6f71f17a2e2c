module sea_bank_decide_cover
  import sea_pkg::*;
  import sea_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        act,
    input op_kind_e    kind,
    input h2d_snp_op_e snoop_op,
    input logic        grant_pending,
    input logic        held,
    input logic        park,
    input logic        lost
);

  logic snoop;

  assign snoop = act && kind == OP_SNOOP;

  // snoop before grant: a grant-pending snoop parked in the mshr that sent the request
  c_snoop_held_grant_pending :
  cover property (@(posedge clk) disable iff (!rst_n) snoop && held);
  c_snoop_grant_pending_answered :
  cover property (@(posedge clk) disable iff (!rst_n) snoop && grant_pending && !held);
  c_snoop_waits_for_granted_fill :
  cover property (@(posedge clk) disable iff (!rst_n) snoop && !held && park);
  c_snoop_inv_upgrade_copy_lost :
  cover property (@(posedge clk) disable iff (!rst_n) snoop && snoop_op == SNP_INV && lost);

endmodule
