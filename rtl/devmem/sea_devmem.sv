module sea_devmem
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter int unsigned BANKS       = 4,
    parameter int unsigned WRITE_SLOTS = 64,
    parameter int unsigned READ_SLOTS  = 32,
    parameter int unsigned QUEUE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    sea_devmem_bank_if.dev    bank  [BANKS],
    sea_hostmem_if.dev        host,
    sea_bias_devmem_if.devmem bias,
    sea_bias_regs_if.devmem   regs,
    sea_err_if.src            errors,

    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic      [  DEV_AXI_ID_W-1:0] m_axi_awid,
    output logic      [        ADDR_W-1:0] m_axi_awaddr,
    output logic      [               7:0] m_axi_awlen,
    output logic      [               2:0] m_axi_awsize,
    output logic      [               1:0] m_axi_awburst,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    output logic      [DEV_AXI_DATA_W-1:0] m_axi_wdata,
    output logic      [DEV_AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    output logic      [DEV_AXI_USER_W-1:0] m_axi_wuser,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    input  logic      [  DEV_AXI_ID_W-1:0] m_axi_bid,
    input  axi_resp_e                      m_axi_bresp,
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,
    output logic      [  DEV_AXI_ID_W-1:0] m_axi_arid,
    output logic      [        ADDR_W-1:0] m_axi_araddr,
    output logic      [               7:0] m_axi_arlen,
    output logic      [               2:0] m_axi_arsize,
    output logic      [               1:0] m_axi_arburst,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready,
    input  logic      [  DEV_AXI_ID_W-1:0] m_axi_rid,
    input  logic      [DEV_AXI_DATA_W-1:0] m_axi_rdata,
    input  axi_resp_e                      m_axi_rresp,
    input  logic                           m_axi_rlast,
    input  logic      [DEV_AXI_USER_W-1:0] m_axi_ruser
);

  localparam int unsigned PENDING = QUEUE_DEPTH + WRITE_SLOTS;
  localparam logic [2:0] SIZE_LINE = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic [LINE_ADDR_W-1:0] base_line;

  // bank side, unpacked
  logic [BANKS-1:0] fill_read_valid;
  logic [BANKS-1:0] fill_read_ready;
  logic [BANKS-1:0][LINE_ADDR_W-1:0] fill_read_line;
  logic [BANKS-1:0][MSHR_IDX_W-1:0] fill_read_mshr;
  logic [BANKS-1:0] fill_valid;
  logic [BANKS-1:0] fill_ready;
  logic fill_beat;
  logic [MSHR_IDX_W-1:0] fill_mshr;
  logic fill_poison;
  logic [BEAT_W-1:0] fill_data;
  logic [BANKS-1:0] victim_valid;
  logic [BANKS-1:0] victim_ready;
  logic [BANKS-1:0][LINE_ADDR_W-1:0] victim_line;
  logic [BANKS-1:0][VICTIM_IDX_W-1:0] victim_index;
  logic [BANKS-1:0] victim_beat;
  logic [BANKS-1:0] victim_poison;
  logic [BANKS-1:0][BEAT_W-1:0] victim_data;
  logic [BANKS-1:0] cancel_valid;
  logic [BANKS-1:0][VICTIM_IDX_W-1:0] cancel_index;
  logic [BANKS-1:0] victim_done;
  logic [VICTIM_IDX_W-1:0] victim_done_index;
  logic victim_done_cancelled;

  // host requests
  logic host_data_accept;
  logic host_read_valid;
  logic host_read_ready;
  logic [LINE_ADDR_W-1:0] host_read_line;
  logic [HOST_TAG_W-1:0] host_read_tag;
  logic [HOST_SLOT_W-1:0] host_read_slot;
  logic host_read_outside;
  logic host_read_done;
  logic [HOST_SLOT_W-1:0] host_read_done_slot;
  logic host_write_valid;
  logic host_write_ready;
  logic [LINE_ADDR_W-1:0] host_write_line;
  logic [HOST_TAG_W-1:0] host_write_tag;
  logic [HOST_SLOT_W-1:0] host_write_slot;
  logic host_write_done;
  logic [HOST_SLOT_W-1:0] host_write_done_slot;

  // read hazards
  logic [PENDING-1:0] pending_valid;
  logic [PENDING-1:0][LINE_ADDR_W-1:0] pending_line;
  logic [PENDING-1:0][WRITE_SEQ_W-1:0] pending_seq;
  logic [WRITE_SEQ_W-1:0] write_seq;

  // errors
  logic write_err_valid;
  logic [LINE_ADDR_W-1:0] write_err_line;
  logic write_err_taken;
  logic read_err_valid;
  logic [LINE_ADDR_W-1:0] read_err_line;
  logic read_err_taken;
  logic host_err_valid;
  logic [LINE_ADDR_W-1:0] host_err_line;
  logic host_err_taken;

  // device memory offsets of window lines
  assign base_line = {regs.dev_window.base, LINE_OFF_W'(0)};

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign fill_read_valid[b]        = bank[b].rd_valid;
    assign bank[b].rd_ready          = fill_read_ready[b];
    assign fill_read_line[b]         = bank[b].rd_line - base_line;
    assign fill_read_mshr[b]         = bank[b].rd_mshr;
    assign bank[b].fill_valid        = fill_valid[b];
    assign fill_ready[b]             = bank[b].fill_ready;
    assign bank[b].fill_beat         = fill_beat;
    assign bank[b].fill_mshr         = fill_mshr;
    assign bank[b].fill_poison       = fill_poison;
    assign bank[b].fill_data         = fill_data;
    assign victim_valid[b]           = bank[b].wr_valid;
    assign bank[b].wr_ready          = victim_ready[b];
    assign victim_line[b]            = bank[b].wr_line - base_line;
    assign victim_index[b]           = bank[b].wr_victim;
    assign victim_beat[b]            = bank[b].wr_beat;
    assign victim_poison[b]          = bank[b].wr_poison;
    assign victim_data[b]            = bank[b].wr_data;
    assign cancel_valid[b]           = bank[b].cancel_valid;
    assign cancel_index[b]           = bank[b].cancel_victim;
    assign bank[b].wr_done           = victim_done[b];
    assign bank[b].wr_done_victim    = victim_done_index;
    assign bank[b].wr_done_cancelled = victim_done_cancelled;
  end

  sea_devmem_write #(
      .BANKS      (BANKS),
      .WRITE_SLOTS(WRITE_SLOTS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_write (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .victim_valid            (victim_valid),
      .victim_ready            (victim_ready),
      .victim_line             (victim_line),
      .victim_index            (victim_index),
      .victim_beat             (victim_beat),
      .victim_poison           (victim_poison),
      .victim_data             (victim_data),
      .cancel_valid            (cancel_valid),
      .cancel_index            (cancel_index),
      .victim_done             (victim_done),
      .victim_done_index       (victim_done_index),
      .victim_done_cancelled   (victim_done_cancelled),
      .host_data_valid         (host_data_accept),
      .host_data_tag           (host.wdata_tag),
      .host_data_beat          (host.wdata_beat),
      .host_data_poison        (host.wdata_poison),
      .host_data_mask          (host.wdata_mask),
      .host_data               (host.wdata),
      .host_write_valid        (host_write_valid),
      .host_write_ready        (host_write_ready),
      .host_write_line         (host_write_line),
      .host_write_tag          (host_write_tag),
      .host_write_slot         (host_write_slot),
      .host_write_done         (host_write_done),
      .host_write_done_slot    (host_write_done_slot),
      .table_write_valid       (bias.table_write_valid),
      .table_write_ready       (bias.table_write_ready),
      .table_write_line        (bias.table_write_line),
      .table_write_word        (bias.table_write_word),
      .table_write_data        (bias.table_write_data),
      .table_write_context     (bias.table_write_context),
      .table_write_done        (bias.table_write_done),
      .table_write_done_context(bias.table_write_done_context),
      .pending_valid           (pending_valid),
      .pending_line            (pending_line),
      .pending_seq             (pending_seq),
      .write_seq               (write_seq),
      .m_axi_awvalid           (m_axi_awvalid),
      .m_axi_awready           (m_axi_awready),
      .m_axi_awid              (m_axi_awid),
      .m_axi_awaddr            (m_axi_awaddr),
      .m_axi_wvalid            (m_axi_wvalid),
      .m_axi_wready            (m_axi_wready),
      .m_axi_wdata             (m_axi_wdata),
      .m_axi_wstrb             (m_axi_wstrb),
      .m_axi_wuser             (m_axi_wuser),
      .m_axi_bvalid            (m_axi_bvalid),
      .m_axi_bready            (m_axi_bready),
      .m_axi_bid               (m_axi_bid),
      .m_axi_bresp             (m_axi_bresp),
      .err_valid               (write_err_valid),
      .err_line                (write_err_line),
      .err_taken               (write_err_taken)
  );

  sea_devmem_read #(
      .BANKS      (BANKS),
      .READ_SLOTS (READ_SLOTS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .PENDING    (PENDING)
  ) u_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .fill_read_valid    (fill_read_valid),
      .fill_read_ready    (fill_read_ready),
      .fill_read_line     (fill_read_line),
      .fill_read_mshr     (fill_read_mshr),
      .fill_valid         (fill_valid),
      .fill_ready         (fill_ready),
      .fill_beat          (fill_beat),
      .fill_mshr          (fill_mshr),
      .fill_poison        (fill_poison),
      .fill_data          (fill_data),
      .host_read_valid    (host_read_valid),
      .host_read_ready    (host_read_ready),
      .host_read_line     (host_read_line),
      .host_read_tag      (host_read_tag),
      .host_read_slot     (host_read_slot),
      .host_read_outside  (host_read_outside),
      .host_data_valid    (host.rdata_valid),
      .host_data_ready    (host.rdata_ready),
      .host_data          (host.rdata),
      .host_read_done     (host_read_done),
      .host_read_done_slot(host_read_done_slot),
      .table_read_valid   (bias.table_read_valid),
      .table_read_ready   (bias.table_read_ready),
      .table_read_line    (bias.table_read_line),
      .table_data_valid   (bias.table_data_valid),
      .table_data_error   (bias.table_data_error),
      .table_data         (bias.table_data),
      .pending_valid      (pending_valid),
      .pending_line       (pending_line),
      .pending_seq        (pending_seq),
      .write_seq          (write_seq),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_ruser        (m_axi_ruser),
      .err_valid          (read_err_valid),
      .err_line           (read_err_line),
      .err_taken          (read_err_taken)
  );

  sea_devmem_host u_host (
      .clk            (clk),
      .rst_n          (rst_n),
      .dev_window     (regs.dev_window),
      .req_valid      (host.req_valid),
      .req            (host.req),
      .req_free       (host.req_free),
      .wdata_valid    (host.wdata_valid),
      .wdata_tag      (host.wdata_tag),
      .wdata_beat     (host.wdata_beat),
      .wdata_mask     (host.wdata_mask),
      .wdata_accept   (host_data_accept),
      .lookup_valid   (bias.host_lookup_valid),
      .lookup_ready   (bias.host_lookup_ready),
      .lookup_line    (bias.host_lookup_line),
      .lookup_slot    (bias.host_lookup_slot),
      .answer_valid   (bias.host_answer_valid),
      .answer_slot    (bias.host_answer_slot),
      .answer_park    (bias.host_answer_park),
      .flip_release   (bias.flip_release),
      .read_valid     (host_read_valid),
      .read_ready     (host_read_ready),
      .read_line      (host_read_line),
      .read_tag       (host_read_tag),
      .read_slot      (host_read_slot),
      .read_outside   (host_read_outside),
      .read_done      (host_read_done),
      .read_done_slot (host_read_done_slot),
      .write_valid    (host_write_valid),
      .write_ready    (host_write_ready),
      .write_line     (host_write_line),
      .write_tag      (host_write_tag),
      .write_slot     (host_write_slot),
      .write_done     (host_write_done),
      .write_done_slot(host_write_done_slot),
      .grant_ack_valid(bias.grant_ack_valid),
      .grant_ack_ready(bias.grant_ack_ready),
      .rsp_valid      (host.rsp_valid),
      .rsp_ready      (host.rsp_ready),
      .rsp            (host.rsp),
      .err_valid      (host_err_valid),
      .err_line       (host_err_line),
      .err_taken      (host_err_taken),
      .err_lost       (errors.lost)
  );

  // bias handshake with the home
  assign host.acquire_valid = bias.acquire_valid;
  assign bias.acquire_ready = host.acquire_ready;
  assign host.acquire_line  = bias.acquire_line;
  assign bias.bias_grant    = host.bias_grant;

  // error reports, one a cycle
  assign write_err_taken = write_err_valid;
  assign read_err_taken  = read_err_valid && !write_err_valid;
  assign host_err_taken  = host_err_valid && !write_err_valid && !read_err_valid;

  always_comb begin
    errors.valid = write_err_valid || read_err_valid || host_err_valid;
    errors.err   = '0;
    if (write_err_valid) begin
      errors.err.kind = ERR_DECODE;
      errors.err.line = write_err_line + base_line;
    end else if (read_err_valid) begin
      errors.err.kind = ERR_DECODE;
      errors.err.line = read_err_line + base_line;
    end else if (host_err_valid) begin
      errors.err.kind = ERR_PROTOCOL;
      errors.err.line = host_err_line;
    end
  end

  // fixed master fields
  assign m_axi_awlen   = '0;
  assign m_axi_awsize  = SIZE_LINE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_wlast   = 1'b1;
  assign m_axi_arlen   = '0;
  assign m_axi_arsize  = SIZE_LINE;
  assign m_axi_arburst = BURST_INCR;

endmodule
