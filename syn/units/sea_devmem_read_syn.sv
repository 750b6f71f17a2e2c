module sea_devmem_read_syn
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter  int unsigned BANKS       = 2,
    localparam int unsigned WRITE_SLOTS = 64,
    localparam int unsigned READ_SLOTS  = 32,
    localparam int unsigned QUEUE_DEPTH = 16,
    localparam int unsigned PENDING     = QUEUE_DEPTH + WRITE_SLOTS
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic      [         BANKS-1:0]                  fill_read_valid,
    output logic      [         BANKS-1:0]                  fill_read_ready,
    input  logic      [         BANKS-1:0][LINE_ADDR_W-1:0] fill_read_line,
    input  logic      [         BANKS-1:0][ MSHR_IDX_W-1:0] fill_read_mshr,
    output logic      [         BANKS-1:0]                  fill_valid,
    input  logic      [         BANKS-1:0]                  fill_ready,
    output logic                                            fill_beat,
    output logic      [    MSHR_IDX_W-1:0]                  fill_mshr,
    output logic                                            fill_poison,
    output logic      [        BEAT_W-1:0]                  fill_data,
    input  logic                                            host_read_valid,
    output logic                                            host_read_ready,
    input  logic      [   LINE_ADDR_W-1:0]                  host_read_line,
    input  logic      [    HOST_TAG_W-1:0]                  host_read_tag,
    input  logic      [   HOST_SLOT_W-1:0]                  host_read_slot,
    input  logic                                            host_read_outside,
    output logic                                            host_data_valid,
    input  logic                                            host_data_ready,
    output d2h_data_t                                       host_data,
    output logic                                            host_read_done,
    output logic      [   HOST_SLOT_W-1:0]                  host_read_done_slot,
    input  logic                                            table_read_valid,
    output logic                                            table_read_ready,
    input  logic      [   LINE_ADDR_W-1:0]                  table_read_line,
    output logic                                            table_data_valid,
    output logic                                            table_data_error,
    output logic      [        LINE_W-1:0]                  table_data,
    input  logic      [       PENDING-1:0]                  pending_valid,
    input  logic      [       PENDING-1:0][LINE_ADDR_W-1:0] pending_line,
    input  logic      [       PENDING-1:0][WRITE_SEQ_W-1:0] pending_seq,
    input  logic      [   WRITE_SEQ_W-1:0]                  write_seq,
    output logic                                            m_axi_arvalid,
    input  logic                                            m_axi_arready,
    output logic      [  DEV_AXI_ID_W-1:0]                  m_axi_arid,
    output logic      [        ADDR_W-1:0]                  m_axi_araddr,
    input  logic                                            m_axi_rvalid,
    output logic                                            m_axi_rready,
    input  logic      [  DEV_AXI_ID_W-1:0]                  m_axi_rid,
    input  logic      [DEV_AXI_DATA_W-1:0]                  m_axi_rdata,
    input  axi_resp_e                                       m_axi_rresp,
    input  logic      [DEV_AXI_USER_W-1:0]                  m_axi_ruser,
    output logic                                            err_valid,
    output logic      [   LINE_ADDR_W-1:0]                  err_line,
    input  logic                                            err_taken
);

  logic rst_n_delayed;
  logic rst_n_sync;

  // reset as the top level synchronizes it
  sea_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_delayed)
  );

  assign rst_n_sync = rst_n & rst_n_delayed;

  sea_devmem_read #(
      .BANKS      (BANKS),
      .READ_SLOTS (READ_SLOTS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .PENDING    (PENDING)
  ) u_read (
      .clk                (clk),
      .rst_n              (rst_n_sync),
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
      .host_data_valid    (host_data_valid),
      .host_data_ready    (host_data_ready),
      .host_data          (host_data),
      .host_read_done     (host_read_done),
      .host_read_done_slot(host_read_done_slot),
      .table_read_valid   (table_read_valid),
      .table_read_ready   (table_read_ready),
      .table_read_line    (table_read_line),
      .table_data_valid   (table_data_valid),
      .table_data_error   (table_data_error),
      .table_data         (table_data),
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
      .err_valid          (err_valid),
      .err_line           (err_line),
      .err_taken          (err_taken)
  );

endmodule
