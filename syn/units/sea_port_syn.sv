module sea_port_syn
  import sea_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter int unsigned BANKS = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        enable,
    input  window_t                     host_window,
    input  window_t                     dev_window,
    input  logic                        s_axi_awvalid,
    output logic                        s_axi_awready,
    input  logic      [   AXI_ID_W-1:0] s_axi_awid,
    input  logic      [ AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic      [            7:0] s_axi_awlen,
    input  logic      [            2:0] s_axi_awsize,
    input  logic      [            1:0] s_axi_awburst,
    input  logic      [   AWUSER_W-1:0] s_axi_awuser,
    input  logic                        s_axi_wvalid,
    output logic                        s_axi_wready,
    input  logic      [ AXI_DATA_W-1:0] s_axi_wdata,
    input  logic      [ AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                        s_axi_wlast,
    output logic                        s_axi_bvalid,
    input  logic                        s_axi_bready,
    output logic      [   AXI_ID_W-1:0] s_axi_bid,
    output logic      [            1:0] s_axi_bresp,
    input  logic                        s_axi_arvalid,
    output logic                        s_axi_arready,
    input  logic      [   AXI_ID_W-1:0] s_axi_arid,
    input  logic      [ AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic      [            7:0] s_axi_arlen,
    input  logic      [            2:0] s_axi_arsize,
    input  logic      [            1:0] s_axi_arburst,
    input  logic      [   ARUSER_W-1:0] s_axi_aruser,
    output logic                        s_axi_rvalid,
    input  logic                        s_axi_rready,
    output logic      [   AXI_ID_W-1:0] s_axi_rid,
    output logic      [ AXI_DATA_W-1:0] s_axi_rdata,
    output logic      [            1:0] s_axi_rresp,
    output logic                        s_axi_rlast,
    output logic      [      BANKS-1:0] bank_valid,
    output bank_req_t [      BANKS-1:0] bank_req,
    input  logic      [      BANKS-1:0] bank_ready,
    input  logic                        rsp_valid,
    input  bank_rsp_t                   rsp,
    input  logic                        rsp_second_valid,
    output logic                        rsp_second_ready,
    input  bank_rsp_t                   rsp_second,
    output logic                        hint_valid,
    input  logic                        hint_ready,
    output logic      [     HINT_W-1:0] hint_descriptor,
    output logic      [STREAM_ID_W-1:0] hint_stream
);

  logic rst_n_delayed;
  logic rst_n_sync;

  sea_req_if bank_req_if[BANKS] ();
  sea_rsp_if rsp_if ();
  sea_rsp_if rsp_second_if ();
  sea_pf_hint_if hint_if ();

  // reset as the top level synchronizes it, so the reset paths are excluded the same way
  sea_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_delayed)
  );

  assign rst_n_sync = rst_n & rst_n_delayed;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_valid[b]        = bank_req_if[b].valid;
    assign bank_req[b]          = bank_req_if[b].req;
    assign bank_req_if[b].ready = bank_ready[b];
  end

  assign rsp_if.valid        = rsp_valid;
  assign rsp_if.rsp          = rsp;
  assign rsp_second_if.valid = rsp_second_valid;
  assign rsp_second_if.rsp   = rsp_second;
  assign rsp_second_ready    = rsp_second_if.ready;
  assign hint_valid          = hint_if.valid;
  assign hint_descriptor     = hint_if.descriptor;
  assign hint_stream         = hint_if.stream;
  assign hint_if.ready       = hint_ready;

  sea_port #(
      .PORT_INDEX(0),
      .BANKS     (BANKS)
  ) u_port (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .enable       (enable),
      .host_window  (host_window),
      .dev_window   (dev_window),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awuser (s_axi_awuser),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_aruser (s_axi_aruser),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .bank_req     (bank_req_if),
      .rsp          (rsp_if),
      .rsp_second   (rsp_second_if),
      .hint         (hint_if)
  );

endmodule
