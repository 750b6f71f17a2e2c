module sea_devmem_syn
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter int unsigned BANKS = 2
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic        [           BANKS-1:0]                   bank_rd_valid,
    output logic        [           BANKS-1:0]                   bank_rd_ready,
    input  logic        [           BANKS-1:0][ LINE_ADDR_W-1:0] bank_rd_line,
    input  logic        [           BANKS-1:0][  MSHR_IDX_W-1:0] bank_rd_mshr,
    output logic        [           BANKS-1:0]                   bank_fill_valid,
    input  logic        [           BANKS-1:0]                   bank_fill_ready,
    output logic        [           BANKS-1:0]                   bank_fill_beat,
    output logic        [           BANKS-1:0][  MSHR_IDX_W-1:0] bank_fill_mshr,
    output logic        [           BANKS-1:0]                   bank_fill_poison,
    output logic        [           BANKS-1:0][      BEAT_W-1:0] bank_fill_data,
    input  logic        [           BANKS-1:0]                   bank_wr_valid,
    output logic        [           BANKS-1:0]                   bank_wr_ready,
    input  logic        [           BANKS-1:0][ LINE_ADDR_W-1:0] bank_wr_line,
    input  logic        [           BANKS-1:0][VICTIM_IDX_W-1:0] bank_wr_victim,
    input  logic        [           BANKS-1:0]                   bank_wr_beat,
    input  logic        [           BANKS-1:0]                   bank_wr_poison,
    input  logic        [           BANKS-1:0][      BEAT_W-1:0] bank_wr_data,
    input  logic        [           BANKS-1:0]                   bank_cancel_valid,
    input  logic        [           BANKS-1:0][VICTIM_IDX_W-1:0] bank_cancel_victim,
    output logic        [           BANKS-1:0]                   bank_wr_done,
    output logic        [           BANKS-1:0][VICTIM_IDX_W-1:0] bank_wr_done_victim,
    output logic        [           BANKS-1:0]                   bank_wr_done_cancelled,
    input  logic                                                 host_req_valid,
    input  h2d_req_t                                             host_req,
    output logic                                                 host_req_free,
    input  logic                                                 host_wdata_valid,
    input  logic        [      HOST_TAG_W-1:0]                   host_wdata_tag,
    input  logic                                                 host_wdata_beat,
    input  logic                                                 host_wdata_poison,
    input  logic        [        BEAT_W/8-1:0]                   host_wdata_mask,
    input  logic        [          BEAT_W-1:0]                   host_wdata,
    output logic                                                 host_rsp_valid,
    input  logic                                                 host_rsp_ready,
    output d2h_rsp_t                                             host_rsp,
    output logic                                                 host_rdata_valid,
    input  logic                                                 host_rdata_ready,
    output d2h_data_t                                            host_rdata,
    output logic                                                 host_acquire_valid,
    input  logic                                                 host_acquire_ready,
    output logic        [     LINE_ADDR_W-1:0]                   host_acquire_line,
    input  logic                                                 host_bias_grant,
    input  logic                                                 bias_table_read_valid,
    output logic                                                 bias_table_read_ready,
    input  logic        [     LINE_ADDR_W-1:0]                   bias_table_read_line,
    output logic                                                 bias_table_data_valid,
    output logic                                                 bias_table_data_error,
    output logic        [          LINE_W-1:0]                   bias_table_data,
    input  logic                                                 bias_table_write_valid,
    output logic                                                 bias_table_write_ready,
    input  logic        [     LINE_ADDR_W-1:0]                   bias_table_write_line,
    input  logic        [TABLE_WORD_IDX_W-1:0]                   bias_table_write_word,
    input  logic        [    TABLE_WORD_W-1:0]                   bias_table_write_data,
    input  logic                                                 bias_table_write_context,
    output logic                                                 bias_table_write_done,
    output logic                                                 bias_table_write_done_context,
    output logic                                                 bias_host_lookup_valid,
    input  logic                                                 bias_host_lookup_ready,
    output logic        [     LINE_ADDR_W-1:0]                   bias_host_lookup_line,
    output logic        [     HOST_SLOT_W-1:0]                   bias_host_lookup_slot,
    input  logic                                                 bias_host_answer_valid,
    input  logic        [     HOST_SLOT_W-1:0]                   bias_host_answer_slot,
    input  logic                                                 bias_host_answer_park,
    input  logic                                                 bias_flip_release,
    input  logic                                                 bias_acquire_valid,
    output logic                                                 bias_acquire_ready,
    input  logic        [     LINE_ADDR_W-1:0]                   bias_acquire_line,
    output logic                                                 bias_bias_grant,
    input  logic                                                 bias_grant_ack_valid,
    output logic                                                 bias_grant_ack_ready,
    input  window_t                                              regs_dev_window,
    output logic                                                 errors_valid,
    output err_report_t                                          errors_err,
    output logic                                                 m_axi_awvalid,
    input  logic                                                 m_axi_awready,
    output logic        [    DEV_AXI_ID_W-1:0]                   m_axi_awid,
    output logic        [          ADDR_W-1:0]                   m_axi_awaddr,
    output logic        [                 7:0]                   m_axi_awlen,
    output logic        [                 2:0]                   m_axi_awsize,
    output logic        [                 1:0]                   m_axi_awburst,
    output logic                                                 m_axi_wvalid,
    input  logic                                                 m_axi_wready,
    output logic        [  DEV_AXI_DATA_W-1:0]                   m_axi_wdata,
    output logic        [  DEV_AXI_STRB_W-1:0]                   m_axi_wstrb,
    output logic                                                 m_axi_wlast,
    output logic        [  DEV_AXI_USER_W-1:0]                   m_axi_wuser,
    input  logic                                                 m_axi_bvalid,
    output logic                                                 m_axi_bready,
    input  logic        [    DEV_AXI_ID_W-1:0]                   m_axi_bid,
    input  axi_resp_e                                            m_axi_bresp,
    output logic                                                 m_axi_arvalid,
    input  logic                                                 m_axi_arready,
    output logic        [    DEV_AXI_ID_W-1:0]                   m_axi_arid,
    output logic        [          ADDR_W-1:0]                   m_axi_araddr,
    output logic        [                 7:0]                   m_axi_arlen,
    output logic        [                 2:0]                   m_axi_arsize,
    output logic        [                 1:0]                   m_axi_arburst,
    input  logic                                                 m_axi_rvalid,
    output logic                                                 m_axi_rready,
    input  logic        [    DEV_AXI_ID_W-1:0]                   m_axi_rid,
    input  logic        [  DEV_AXI_DATA_W-1:0]                   m_axi_rdata,
    input  axi_resp_e                                            m_axi_rresp,
    input  logic                                                 m_axi_rlast,
    input  logic        [  DEV_AXI_USER_W-1:0]                   m_axi_ruser
);

  logic rst_n_delayed;
  logic rst_n_sync;
  sea_devmem_bank_if bank_bus[BANKS] ();
  sea_hostmem_if host_bus ();
  sea_bias_devmem_if bias_bus ();
  sea_bias_regs_if regs_bus ();
  sea_err_if errors_bus ();

  // reset as the top level synchronizes it
  sea_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_delayed)
  );

  assign rst_n_sync = rst_n & rst_n_delayed;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_bus[b].rd_valid      = bank_rd_valid[b];
    assign bank_rd_ready[b]          = bank_bus[b].rd_ready;
    assign bank_bus[b].rd_line       = bank_rd_line[b];
    assign bank_bus[b].rd_mshr       = bank_rd_mshr[b];
    assign bank_fill_valid[b]        = bank_bus[b].fill_valid;
    assign bank_bus[b].fill_ready    = bank_fill_ready[b];
    assign bank_fill_beat[b]         = bank_bus[b].fill_beat;
    assign bank_fill_mshr[b]         = bank_bus[b].fill_mshr;
    assign bank_fill_poison[b]       = bank_bus[b].fill_poison;
    assign bank_fill_data[b]         = bank_bus[b].fill_data;
    assign bank_bus[b].wr_valid      = bank_wr_valid[b];
    assign bank_wr_ready[b]          = bank_bus[b].wr_ready;
    assign bank_bus[b].wr_line       = bank_wr_line[b];
    assign bank_bus[b].wr_victim     = bank_wr_victim[b];
    assign bank_bus[b].wr_beat       = bank_wr_beat[b];
    assign bank_bus[b].wr_poison     = bank_wr_poison[b];
    assign bank_bus[b].wr_data       = bank_wr_data[b];
    assign bank_bus[b].cancel_valid  = bank_cancel_valid[b];
    assign bank_bus[b].cancel_victim = bank_cancel_victim[b];
    assign bank_wr_done[b]           = bank_bus[b].wr_done;
    assign bank_wr_done_victim[b]    = bank_bus[b].wr_done_victim;
    assign bank_wr_done_cancelled[b] = bank_bus[b].wr_done_cancelled;
  end

  assign host_bus.req_valid            = host_req_valid;
  assign host_bus.req                  = host_req;
  assign host_req_free                 = host_bus.req_free;
  assign host_bus.wdata_valid          = host_wdata_valid;
  assign host_bus.wdata_tag            = host_wdata_tag;
  assign host_bus.wdata_beat           = host_wdata_beat;
  assign host_bus.wdata_poison         = host_wdata_poison;
  assign host_bus.wdata_mask           = host_wdata_mask;
  assign host_bus.wdata                = host_wdata;
  assign host_rsp_valid                = host_bus.rsp_valid;
  assign host_bus.rsp_ready            = host_rsp_ready;
  assign host_rsp                      = host_bus.rsp;
  assign host_rdata_valid              = host_bus.rdata_valid;
  assign host_bus.rdata_ready          = host_rdata_ready;
  assign host_rdata                    = host_bus.rdata;
  assign host_acquire_valid            = host_bus.acquire_valid;
  assign host_bus.acquire_ready        = host_acquire_ready;
  assign host_acquire_line             = host_bus.acquire_line;
  assign host_bus.bias_grant           = host_bias_grant;

  assign bias_bus.table_read_valid     = bias_table_read_valid;
  assign bias_table_read_ready         = bias_bus.table_read_ready;
  assign bias_bus.table_read_line      = bias_table_read_line;
  assign bias_table_data_valid         = bias_bus.table_data_valid;
  assign bias_table_data_error         = bias_bus.table_data_error;
  assign bias_table_data               = bias_bus.table_data;
  assign bias_bus.table_write_valid    = bias_table_write_valid;
  assign bias_table_write_ready        = bias_bus.table_write_ready;
  assign bias_bus.table_write_line     = bias_table_write_line;
  assign bias_bus.table_write_word     = bias_table_write_word;
  assign bias_bus.table_write_data     = bias_table_write_data;
  assign bias_bus.table_write_context  = bias_table_write_context;
  assign bias_table_write_done         = bias_bus.table_write_done;
  assign bias_table_write_done_context = bias_bus.table_write_done_context;
  assign bias_host_lookup_valid        = bias_bus.host_lookup_valid;
  assign bias_bus.host_lookup_ready    = bias_host_lookup_ready;
  assign bias_host_lookup_line         = bias_bus.host_lookup_line;
  assign bias_host_lookup_slot         = bias_bus.host_lookup_slot;
  assign bias_bus.host_answer_valid    = bias_host_answer_valid;
  assign bias_bus.host_answer_slot     = bias_host_answer_slot;
  assign bias_bus.host_answer_park     = bias_host_answer_park;
  assign bias_bus.flip_release         = bias_flip_release;
  assign bias_bus.acquire_valid        = bias_acquire_valid;
  assign bias_acquire_ready            = bias_bus.acquire_ready;
  assign bias_bus.acquire_line         = bias_acquire_line;
  assign bias_bias_grant               = bias_bus.bias_grant;
  assign bias_bus.grant_ack_valid      = bias_grant_ack_valid;
  assign bias_grant_ack_ready          = bias_bus.grant_ack_ready;

  assign regs_bus.dev_window           = regs_dev_window;

  assign errors_valid                  = errors_bus.valid;
  assign errors_err                    = errors_bus.err;

  sea_devmem #(
      .BANKS(BANKS)
  ) u_devmem (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .bank         (bank_bus),
      .host         (host_bus),
      .bias         (bias_bus),
      .regs         (regs_bus),
      .errors       (errors_bus),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_ruser  (m_axi_ruser)
  );

endmodule
