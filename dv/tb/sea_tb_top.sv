module sea_tb_top
  import sea_pkg::*;
#(
    parameter int unsigned CAPACITY       = 512 * 1024,
    parameter int unsigned WAYS           = 8,
    parameter int unsigned BANKS          = 4,
    parameter int unsigned PORTS          = 4,
    parameter int unsigned MSHRS          = 96,
    parameter int unsigned STRIDE_ENGINES = 16,
    parameter int unsigned WALKERS        = 4,
    parameter bit          DEVICE_MEM     = 1'b0
);
  import sea_tb_report_pkg::*;
  import sea_tb_pkg::*;
  import sea_tests_pkg::*;
  import sea_devmem_tb_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;

  logic clk;
  logic rst_n;

  sea_ctrl_tb_if ctrl (.clk(clk));
  sea_apb_tb_if apb (.clk(clk));
  sea_link_tb_if link (
    .clk  (clk),
    .rst_n(rst_n)
  );
  sea_axi_tb_if axi[PORTS] (.clk(clk));
  sea_devmem_tb_if devmem (
    .clk  (clk),
    .rst_n(rst_n)
  );

  // flat accelerator port signals
  logic [         PORTS-1:0]                 s_axi_awvalid;
  logic [         PORTS-1:0]                 s_axi_awready;
  logic [         PORTS-1:0][  AXI_ID_W-1:0] s_axi_awid;
  logic [         PORTS-1:0][AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [         PORTS-1:0][           7:0] s_axi_awlen;
  logic [         PORTS-1:0][           2:0] s_axi_awsize;
  logic [         PORTS-1:0][           1:0] s_axi_awburst;
  logic [         PORTS-1:0][  AWUSER_W-1:0] s_axi_awuser;
  logic [         PORTS-1:0]                 s_axi_wvalid;
  logic [         PORTS-1:0]                 s_axi_wready;
  logic [         PORTS-1:0][AXI_DATA_W-1:0] s_axi_wdata;
  logic [         PORTS-1:0][AXI_STRB_W-1:0] s_axi_wstrb;
  logic [         PORTS-1:0]                 s_axi_wlast;
  logic [         PORTS-1:0]                 s_axi_bvalid;
  logic [         PORTS-1:0]                 s_axi_bready;
  logic [         PORTS-1:0][  AXI_ID_W-1:0] s_axi_bid;
  logic [         PORTS-1:0][           1:0] s_axi_bresp;
  logic [         PORTS-1:0]                 s_axi_arvalid;
  logic [         PORTS-1:0]                 s_axi_arready;
  logic [         PORTS-1:0][  AXI_ID_W-1:0] s_axi_arid;
  logic [         PORTS-1:0][AXI_ADDR_W-1:0] s_axi_araddr;
  logic [         PORTS-1:0][           7:0] s_axi_arlen;
  logic [         PORTS-1:0][           2:0] s_axi_arsize;
  logic [         PORTS-1:0][           1:0] s_axi_arburst;
  logic [         PORTS-1:0][  ARUSER_W-1:0] s_axi_aruser;
  logic [         PORTS-1:0]                 s_axi_rvalid;
  logic [         PORTS-1:0]                 s_axi_rready;
  logic [         PORTS-1:0][  AXI_ID_W-1:0] s_axi_rid;
  logic [         PORTS-1:0][AXI_DATA_W-1:0] s_axi_rdata;
  logic [         PORTS-1:0][           1:0] s_axi_rresp;
  logic [         PORTS-1:0]                 s_axi_rlast;

  // device memory master, d build only
  logic                                      m_axi_awvalid;
  logic [  DEV_AXI_ID_W-1:0]                 m_axi_awid;
  logic [    AXI_ADDR_W-1:0]                 m_axi_awaddr;
  logic [               7:0]                 m_axi_awlen;
  logic [               2:0]                 m_axi_awsize;
  logic [               1:0]                 m_axi_awburst;
  logic                                      m_axi_wvalid;
  logic [DEV_AXI_DATA_W-1:0]                 m_axi_wdata;
  logic [DEV_AXI_STRB_W-1:0]                 m_axi_wstrb;
  logic                                      m_axi_wlast;
  logic [DEV_AXI_USER_W-1:0]                 m_axi_wuser;
  logic                                      m_axi_bready;
  logic                                      m_axi_arvalid;
  logic [  DEV_AXI_ID_W-1:0]                 m_axi_arid;
  logic [    AXI_ADDR_W-1:0]                 m_axi_araddr;
  logic [               7:0]                 m_axi_arlen;
  logic [               2:0]                 m_axi_arsize;
  logic [               1:0]                 m_axi_arburst;
  logic                                      m_axi_rready;

  logic                                      m_axi_awready;
  logic                                      m_axi_wready;
  logic                                      m_axi_bvalid;
  logic [  DEV_AXI_ID_W-1:0]                 m_axi_bid;
  logic [               1:0]                 m_axi_bresp;
  logic                                      m_axi_arready;
  logic                                      m_axi_rvalid;
  logic [  DEV_AXI_ID_W-1:0]                 m_axi_rid;
  logic [DEV_AXI_DATA_W-1:0]                 m_axi_rdata;
  logic [               1:0]                 m_axi_rresp;
  logic                                      m_axi_rlast;
  logic [DEV_AXI_USER_W-1:0]                 m_axi_ruser;

  // the device memory model answers the master in the d build; the h build's inputs stay low
  assign devmem.awvalid = m_axi_awvalid;
  assign devmem.awid    = m_axi_awid;
  assign devmem.awaddr  = m_axi_awaddr;
  assign devmem.awlen   = m_axi_awlen;
  assign devmem.awsize  = m_axi_awsize;
  assign devmem.awburst = m_axi_awburst;
  assign devmem.wvalid  = m_axi_wvalid;
  assign devmem.wdata   = m_axi_wdata;
  assign devmem.wstrb   = m_axi_wstrb;
  assign devmem.wlast   = m_axi_wlast;
  assign devmem.wuser   = m_axi_wuser;
  assign devmem.bready  = m_axi_bready;
  assign devmem.arvalid = m_axi_arvalid;
  assign devmem.arid    = m_axi_arid;
  assign devmem.araddr  = m_axi_araddr;
  assign devmem.arlen   = m_axi_arlen;
  assign devmem.arsize  = m_axi_arsize;
  assign devmem.arburst = m_axi_arburst;
  assign devmem.rready  = m_axi_rready;
  assign m_axi_awready  = DEVICE_MEM ? devmem.awready : 1'b0;
  assign m_axi_wready   = DEVICE_MEM ? devmem.wready : 1'b0;
  assign m_axi_bvalid   = DEVICE_MEM ? devmem.bvalid : 1'b0;
  assign m_axi_bid      = DEVICE_MEM ? devmem.bid : '0;
  assign m_axi_bresp    = DEVICE_MEM ? devmem.bresp : '0;
  assign m_axi_arready  = DEVICE_MEM ? devmem.arready : 1'b0;
  assign m_axi_rvalid   = DEVICE_MEM ? devmem.rvalid : 1'b0;
  assign m_axi_rid      = DEVICE_MEM ? devmem.rid : '0;
  assign m_axi_rdata    = DEVICE_MEM ? devmem.rdata : '0;
  assign m_axi_rresp    = DEVICE_MEM ? devmem.rresp : '0;
  assign m_axi_rlast    = DEVICE_MEM ? devmem.rlast : 1'b0;
  assign m_axi_ruser    = DEVICE_MEM ? devmem.ruser : '0;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign s_axi_awvalid[p] = axi[p].awvalid;
    assign s_axi_awid[p]    = axi[p].awid;
    assign s_axi_awaddr[p]  = axi[p].awaddr;
    assign s_axi_awlen[p]   = axi[p].awlen;
    assign s_axi_awsize[p]  = axi[p].awsize;
    assign s_axi_awburst[p] = axi[p].awburst;
    assign s_axi_awuser[p]  = axi[p].awuser;
    assign s_axi_wvalid[p]  = axi[p].wvalid;
    assign s_axi_wdata[p]   = axi[p].wdata;
    assign s_axi_wstrb[p]   = axi[p].wstrb;
    assign s_axi_wlast[p]   = axi[p].wlast;
    assign s_axi_bready[p]  = axi[p].bready;
    assign s_axi_arvalid[p] = axi[p].arvalid;
    assign s_axi_arid[p]    = axi[p].arid;
    assign s_axi_araddr[p]  = axi[p].araddr;
    assign s_axi_arlen[p]   = axi[p].arlen;
    assign s_axi_arsize[p]  = axi[p].arsize;
    assign s_axi_arburst[p] = axi[p].arburst;
    assign s_axi_aruser[p]  = axi[p].aruser;
    assign s_axi_rready[p]  = axi[p].rready;
    assign axi[p].awready   = s_axi_awready[p];
    assign axi[p].wready    = s_axi_wready[p];
    assign axi[p].bvalid    = s_axi_bvalid[p];
    assign axi[p].bid       = s_axi_bid[p];
    assign axi[p].bresp     = s_axi_bresp[p];
    assign axi[p].arready   = s_axi_arready[p];
    assign axi[p].rvalid    = s_axi_rvalid[p];
    assign axi[p].rid       = s_axi_rid[p];
    assign axi[p].rdata     = s_axi_rdata[p];
    assign axi[p].rresp     = s_axi_rresp[p];
    assign axi[p].rlast     = s_axi_rlast[p];

    initial begin
      sea_tb_vifs::axi[p] = axi[p];
    end
  end

  assign rst_n = ctrl.rst_n;

  sea_top #(
    .CAPACITY      (CAPACITY),
    .WAYS          (WAYS),
    .BANKS         (BANKS),
    .PORTS         (PORTS),
    .MSHRS         (MSHRS),
    .STRIDE_ENGINES(STRIDE_ENGINES),
    .WALKERS       (WALKERS),
    .DEVICE_MEM    (DEVICE_MEM)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axi_awvalid        (s_axi_awvalid),
    .s_axi_awready        (s_axi_awready),
    .s_axi_awid           (s_axi_awid),
    .s_axi_awaddr         (s_axi_awaddr),
    .s_axi_awlen          (s_axi_awlen),
    .s_axi_awsize         (s_axi_awsize),
    .s_axi_awburst        (s_axi_awburst),
    .s_axi_awuser         (s_axi_awuser),
    .s_axi_wvalid         (s_axi_wvalid),
    .s_axi_wready         (s_axi_wready),
    .s_axi_wdata          (s_axi_wdata),
    .s_axi_wstrb          (s_axi_wstrb),
    .s_axi_wlast          (s_axi_wlast),
    .s_axi_bvalid         (s_axi_bvalid),
    .s_axi_bready         (s_axi_bready),
    .s_axi_bid            (s_axi_bid),
    .s_axi_bresp          (s_axi_bresp),
    .s_axi_arvalid        (s_axi_arvalid),
    .s_axi_arready        (s_axi_arready),
    .s_axi_arid           (s_axi_arid),
    .s_axi_araddr         (s_axi_araddr),
    .s_axi_arlen          (s_axi_arlen),
    .s_axi_arsize         (s_axi_arsize),
    .s_axi_arburst        (s_axi_arburst),
    .s_axi_aruser         (s_axi_aruser),
    .s_axi_rvalid         (s_axi_rvalid),
    .s_axi_rready         (s_axi_rready),
    .s_axi_rid            (s_axi_rid),
    .s_axi_rdata          (s_axi_rdata),
    .s_axi_rresp          (s_axi_rresp),
    .s_axi_rlast          (s_axi_rlast),
    .apb_psel             (apb.psel),
    .apb_penable          (apb.penable),
    .apb_pwrite           (apb.pwrite),
    .apb_paddr            (apb.paddr),
    .apb_pwdata           (apb.pwdata),
    .apb_pstrb            (apb.pstrb),
    .apb_prdata           (apb.prdata),
    .apb_pready           (apb.pready),
    .apb_pslverr          (apb.pslverr),
    .irq                  (apb.irq),
    .d2h_req_valid        (link.d2h_req_valid),
    .d2h_req_opcode       (link.d2h_req_opcode),
    .d2h_req_tag          (link.d2h_req_tag),
    .d2h_req_line         (link.d2h_req_line),
    .d2h_req_credit       (link.d2h_req_credit),
    .d2h_snprsp_valid     (link.d2h_snprsp_valid),
    .d2h_snprsp_opcode    (link.d2h_snprsp_opcode),
    .d2h_snprsp_id        (link.d2h_snprsp_id),
    .d2h_snprsp_credit    (link.d2h_snprsp_credit),
    .d2h_data_valid       (link.d2h_data_valid),
    .d2h_data_kind        (link.d2h_data_kind),
    .d2h_data_tag         (link.d2h_data_tag),
    .d2h_data_beat        (link.d2h_data_beat),
    .d2h_data_poison      (link.d2h_data_poison),
    .d2h_data_data        (link.d2h_data_data),
    .d2h_data_credit      (link.d2h_data_credit),
    .d2h_rsp_valid        (link.d2h_rsp_valid),
    .d2h_rsp_opcode       (link.d2h_rsp_opcode),
    .d2h_rsp_tag          (link.d2h_rsp_tag),
    .d2h_rsp_credit       (link.d2h_rsp_credit),
    .h2d_rsp_valid        (link.h2d_rsp_valid),
    .h2d_rsp_opcode       (link.h2d_rsp_opcode),
    .h2d_rsp_with_data    (link.h2d_rsp_with_data),
    .h2d_rsp_tag          (link.h2d_rsp_tag),
    .h2d_rsp_credit       (link.h2d_rsp_credit),
    .h2d_snp_valid        (link.h2d_snp_valid),
    .h2d_snp_opcode       (link.h2d_snp_opcode),
    .h2d_snp_id           (link.h2d_snp_id),
    .h2d_snp_grant_pending(link.h2d_snp_grant_pending),
    .h2d_snp_grant_tag    (link.h2d_snp_grant_tag),
    .h2d_snp_line         (link.h2d_snp_line),
    .h2d_snp_credit       (link.h2d_snp_credit),
    .h2d_data_valid       (link.h2d_data_valid),
    .h2d_data_kind        (link.h2d_data_kind),
    .h2d_data_tag         (link.h2d_data_tag),
    .h2d_data_beat        (link.h2d_data_beat),
    .h2d_data_poison      (link.h2d_data_poison),
    .h2d_data_mask        (link.h2d_data_mask),
    .h2d_data_data        (link.h2d_data_data),
    .h2d_data_credit      (link.h2d_data_credit),
    .h2d_req_valid        (link.h2d_req_valid),
    .h2d_req_opcode       (link.h2d_req_opcode),
    .h2d_req_tag          (link.h2d_req_tag),
    .h2d_req_line         (link.h2d_req_line),
    .h2d_req_credit       (link.h2d_req_credit),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (m_axi_awready),
    .m_axi_awid           (m_axi_awid),
    .m_axi_awaddr         (m_axi_awaddr),
    .m_axi_awlen          (m_axi_awlen),
    .m_axi_awsize         (m_axi_awsize),
    .m_axi_awburst        (m_axi_awburst),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (m_axi_wready),
    .m_axi_wdata          (m_axi_wdata),
    .m_axi_wstrb          (m_axi_wstrb),
    .m_axi_wlast          (m_axi_wlast),
    .m_axi_wuser          (m_axi_wuser),
    .m_axi_bvalid         (m_axi_bvalid),
    .m_axi_bready         (m_axi_bready),
    .m_axi_bid            (m_axi_bid),
    .m_axi_bresp          (m_axi_bresp),
    .m_axi_arvalid        (m_axi_arvalid),
    .m_axi_arready        (m_axi_arready),
    .m_axi_arid           (m_axi_arid),
    .m_axi_araddr         (m_axi_araddr),
    .m_axi_arlen          (m_axi_arlen),
    .m_axi_arsize         (m_axi_arsize),
    .m_axi_arburst        (m_axi_arburst),
    .m_axi_rvalid         (m_axi_rvalid),
    .m_axi_rready         (m_axi_rready),
    .m_axi_rid            (m_axi_rid),
    .m_axi_rdata          (m_axi_rdata),
    .m_axi_rresp          (m_axi_rresp),
    .m_axi_rlast          (m_axi_rlast),
    .m_axi_ruser          (m_axi_ruser)
  );

  // the h build has no device memory, so its master must stay silent
  always @(negedge clk) begin
    if (!DEVICE_MEM && rst_n === 1'b1 && (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 ||
                           m_axi_arvalid !== 1'b0 || link.d2h_rsp_valid !== 1'b0)) begin
      sea_tb_report::error("top", "device memory master or d2h rsp active in the h build");
    end
  end

  // outputs held quiet in reset and in the two resynchronization cycles after it; the d build
  // adds the device memory master and the host request side of the link
  int unsigned reset_low_cycles;
  int unsigned reset_high_cycles;
  bit reset_seen;
  bit reset_reported;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      reset_low_cycles <= reset_low_cycles + 1;
      reset_high_cycles <= 0;
      reset_seen <= 1'b1;
    end else begin
      reset_low_cycles  <= 0;
      reset_high_cycles <= reset_high_cycles + 1;
      if (reset_high_cycles == 2) begin
        reset_reported = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    if (ctrl.check_reset_outputs && ((rst_n !== 1'b1 && reset_low_cycles >= 1) ||
                                     (rst_n === 1'b1 && reset_high_cycles < 2 && reset_seen)))
    begin
      if (!reset_reported && (apb.pready !== 1'b0 || apb.irq !== 1'b0 || s_axi_arready !== '0 ||
          s_axi_awready !== '0 || s_axi_wready !== '0 || s_axi_rvalid !== '0 ||
          s_axi_bvalid !== '0 || link.d2h_req_valid !== 1'b0 || link.d2h_snprsp_valid !== 1'b0 ||
          link.d2h_data_valid !== 1'b0 || link.h2d_rsp_credit !== 1'b0 ||
          link.h2d_snp_credit !== 1'b0 || link.h2d_data_credit !== 1'b0 ||
          (DEVICE_MEM && (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 ||
          m_axi_arvalid !== 1'b0 || link.d2h_rsp_valid !== 1'b0 ||
          link.h2d_req_credit !== 1'b0)))) begin
        reset_reported = 1'b1;
        sea_tb_report::error("top", $sformatf(
                             "output active in reset (first cycle shown): pready %b irq %b arready %b awready %b wready %b rvalid %b bvalid %b link %b%b%b credits %b%b%b",
                             apb.pready,
                             apb.irq,
                             s_axi_arready,
                             s_axi_awready,
                             s_axi_wready,
                             s_axi_rvalid,
                             s_axi_bvalid,
                             link.d2h_req_valid,
                             link.d2h_snprsp_valid,
                             link.d2h_data_valid,
                             link.h2d_rsp_credit,
                             link.h2d_snp_credit,
                             link.h2d_data_credit
                             ));
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial begin
    reset_low_cycles = 0;
    reset_high_cycles = 0;
    reset_seen = 1'b0;
    reset_reported = 1'b0;
    ctrl.rst_n = 1'b0;
    ctrl.cycle_budget = 0;
    ctrl.check_reset_outputs = 1'b0;
    sea_tb_vifs::apb = apb;
    sea_tb_vifs::link = link;
    sea_tb_vifs::ctrl = ctrl;
    sea_tb_cfg::capacity = CAPACITY;
    sea_tb_cfg::ways = WAYS;
    sea_tb_cfg::banks = BANKS;
    sea_tb_cfg::ports = PORTS;
    sea_tb_cfg::mshrs = MSHRS;
    sea_tb_cfg::stride_engines = STRIDE_ENGINES;
    sea_tb_cfg::walkers = WALKERS;
    sea_tb_cfg::device_mem = DEVICE_MEM;
  end

  // the host environment keeps the cycle count
  always @(negedge clk) begin
    if (ctrl.cycle_budget > 0 && longint'(sea_tb_report::cycle) > ctrl.cycle_budget) begin
      sea_tb_report::error(
          "watchdog", $sformatf(
          "test %s exceeded its budget of %0d cycles", sea_tb_report::test_name, ctrl.cycle_budget
          ));
      sea_tb_report::summary();
      $finish;
    end
  end

  // the device memory slave answers from the first cycle, whatever the test
  initial begin
    longint unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    sea_devmem_vifs::devmem = devmem;
    if (DEVICE_MEM) begin
      sea_devmem_vifs::model = new(devmem, seed);
      fork
        sea_devmem_vifs::model.run();
      join_none
    end
  end

  initial begin
    string name;
    longint unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) begin
      name = "smoke";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    sea_tb_report::test_name = name;
    process::self().srandom(int'(seed));
    #1;
    run_test(name, seed);
    sea_tb_report::summary();
    $finish;
  end

  final begin
    sea_tb_report::summary();
  end

endmodule
