module sea_bank_data_cover
  import sea_pkg::*;
  import sea_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        valid,
    input data_op_e    dop,
    input logic        dirty,
    input logic        poison,
    input logic        from_victim,
    input h2d_snp_op_e snoop_op,
    input logic        ue,
    input logic        ue_dirty,
    input logic        ue_replay,
    input logic        scrub
);

  // uncorrectable and corrected data errors by where they are found
  c_dbe_dirty_victim :
  cover property (@(posedge clk) disable iff (!rst_n) ue && dop == DOP_VICTIM && dirty);
  c_dbe_dirty_line :
  cover property (@(posedge clk) disable iff (!rst_n) ue_dirty);
  c_dbe_clean_line_refetch :
  cover property (@(posedge clk) disable iff (!rst_n) ue_replay);
  c_dbe_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) ue && dop == DOP_SNOOP);
  c_sbe_scrub :
  cover property (@(posedge clk) disable iff (!rst_n) scrub);
  c_poisoned_line_hit :
  cover property (@(posedge clk) disable iff (!rst_n) valid && dop == DOP_RESPOND && poison);

  // snoops that a victim entry answers
  c_snoop_inv_victim :
  cover property (@(posedge clk) disable iff (!rst_n)
    valid && dop == DOP_SNOOP && from_victim && snoop_op == SNP_INV);
  c_snoop_shared_victim :
  cover property (@(posedge clk) disable iff (!rst_n)
    valid && dop == DOP_SNOOP && from_victim && snoop_op == SNP_SHARED);

  c_read_modify_write :
  cover property (@(posedge clk) disable iff (!rst_n) valid && dop == DOP_RMW);
  c_upgrade_copy :
  cover property (@(posedge clk) disable iff (!rst_n) valid && dop == DOP_UPGRADE);

endmodule
