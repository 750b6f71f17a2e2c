interface sea_devmem_tb_if;
  import sea_pkg::*;

  logic                           clk;
  logic                           rst_n;

  logic                           awvalid;
  logic                           awready;
  logic      [  DEV_AXI_ID_W-1:0] awid;
  logic      [        ADDR_W-1:0] awaddr;
  logic      [               7:0] awlen;
  logic      [               2:0] awsize;
  logic      [               1:0] awburst;
  logic                           wvalid;
  logic                           wready;
  logic      [DEV_AXI_DATA_W-1:0] wdata;
  logic      [DEV_AXI_STRB_W-1:0] wstrb;
  logic                           wlast;
  logic      [DEV_AXI_USER_W-1:0] wuser;
  logic                           bvalid;
  logic                           bready;
  logic      [  DEV_AXI_ID_W-1:0] bid;
  axi_resp_e                      bresp;
  logic                           arvalid;
  logic                           arready;
  logic      [  DEV_AXI_ID_W-1:0] arid;
  logic      [        ADDR_W-1:0] araddr;
  logic      [               7:0] arlen;
  logic      [               2:0] arsize;
  logic      [               1:0] arburst;
  logic                           rvalid;
  logic                           rready;
  logic      [  DEV_AXI_ID_W-1:0] rid;
  logic      [DEV_AXI_DATA_W-1:0] rdata;
  axi_resp_e                      rresp;
  logic                           rlast;
  logic      [DEV_AXI_USER_W-1:0] ruser;
endinterface
