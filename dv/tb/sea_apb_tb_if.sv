interface sea_apb_tb_if (
  input logic clk
);
  import sea_pkg::*;

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

endinterface
