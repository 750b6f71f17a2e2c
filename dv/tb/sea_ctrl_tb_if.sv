interface sea_ctrl_tb_if (
  input logic clk
);

  logic   rst_n;
  longint cycle_budget;
  bit     check_reset_outputs;

endinterface
