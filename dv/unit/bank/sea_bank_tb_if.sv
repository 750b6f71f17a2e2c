interface sea_bank_tb_if;
  logic clk;
  logic rst_n;
  sea_pf_pkg::pf_ctrl_t pf_fields;
endinterface
