interface sea_devmem_tb_if (
    input logic clk,
    input logic rst_n
);
  import sea_pkg::*;

  // write address
  logic                      awvalid;
  logic                      awready;
  logic [  DEV_AXI_ID_W-1:0] awid;
  logic [    AXI_ADDR_W-1:0] awaddr;
  logic [               7:0] awlen;
  logic [               2:0] awsize;
  logic [               1:0] awburst;

  // write data
  logic                      wvalid;
  logic                      wready;
  logic [DEV_AXI_DATA_W-1:0] wdata;
  logic [DEV_AXI_STRB_W-1:0] wstrb;
  logic                      wlast;
  logic [DEV_AXI_USER_W-1:0] wuser;

  // write response
  logic                      bvalid;
  logic                      bready;
  logic [  DEV_AXI_ID_W-1:0] bid;
  logic [               1:0] bresp;

  // read address
  logic                      arvalid;
  logic                      arready;
  logic [  DEV_AXI_ID_W-1:0] arid;
  logic [    AXI_ADDR_W-1:0] araddr;
  logic [               7:0] arlen;
  logic [               2:0] arsize;
  logic [               1:0] arburst;

  // read data
  logic                      rvalid;
  logic                      rready;
  logic [  DEV_AXI_ID_W-1:0] rid;
  logic [DEV_AXI_DATA_W-1:0] rdata;
  logic [               1:0] rresp;
  logic                      rlast;
  logic [DEV_AXI_USER_W-1:0] ruser;

endinterface
