interface sea_bank_tb_if;
  logic clk;
  logic rst_n;
endinterface
