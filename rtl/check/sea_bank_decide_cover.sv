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
    input logic        lost,
    input logic        hit,
    input logic        owner_changed,
    input logic        entry_stale,
    input logic        way_busy,
    input logic        kill,
    input logic        protocol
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

  // s2 choices that s3 finds out of date
  c_port_owner_changed :
  cover property (@(posedge clk) disable iff (!rst_n) act && kind == OP_PORT && owner_changed);
  c_snoop_entry_stale :
  cover property (@(posedge clk) disable iff (!rst_n) snoop && entry_stale);
  c_port_way_busy :
  cover property (@(posedge clk) disable iff (!rst_n) act && kind == OP_PORT && way_busy && kill);
  // a snoop to a device-bias line that the device keeps outside its tags
  c_snoop_device_bias_entry :
  cover property (@(posedge clk) disable iff (!rst_n) snoop && protocol && !hit);

endmodule
