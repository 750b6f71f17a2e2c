module sea_devmem_host_syn
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter  int unsigned BANKS       = 2,
    localparam int unsigned WRITE_SLOTS = 64,
    localparam int unsigned READ_SLOTS  = 32,
    localparam int unsigned QUEUE_DEPTH = 16,
    localparam int unsigned PENDING     = QUEUE_DEPTH + WRITE_SLOTS
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  window_t                    dev_window,
    input  logic                       req_valid,
    input  h2d_req_t                   req,
    output logic                       req_free,
    input  logic                       wdata_valid,
    input  logic     [ HOST_TAG_W-1:0] wdata_tag,
    input  logic                       wdata_beat,
    input  logic     [   BEAT_W/8-1:0] wdata_mask,
    output logic                       wdata_accept,
    output logic                       lookup_valid,
    input  logic                       lookup_ready,
    output logic     [LINE_ADDR_W-1:0] lookup_line,
    output logic     [HOST_SLOT_W-1:0] lookup_slot,
    input  logic                       answer_valid,
    input  logic     [HOST_SLOT_W-1:0] answer_slot,
    input  logic                       answer_park,
    input  logic                       flip_release,
    output logic                       read_valid,
    input  logic                       read_ready,
    output logic     [LINE_ADDR_W-1:0] read_line,
    output logic     [ HOST_TAG_W-1:0] read_tag,
    output logic     [HOST_SLOT_W-1:0] read_slot,
    output logic                       read_outside,
    input  logic                       read_done,
    input  logic     [HOST_SLOT_W-1:0] read_done_slot,
    output logic                       write_valid,
    input  logic                       write_ready,
    output logic     [LINE_ADDR_W-1:0] write_line,
    output logic     [ HOST_TAG_W-1:0] write_tag,
    output logic     [HOST_SLOT_W-1:0] write_slot,
    input  logic                       write_done,
    input  logic     [HOST_SLOT_W-1:0] write_done_slot,
    input  logic                       grant_ack_valid,
    output logic                       grant_ack_ready,
    output logic                       rsp_valid,
    input  logic                       rsp_ready,
    output d2h_rsp_t                   rsp,
    output logic                       err_valid,
    output logic     [LINE_ADDR_W-1:0] err_line,
    input  logic                       err_taken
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

  sea_devmem_host u_host (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .dev_window     (dev_window),
      .req_valid      (req_valid),
      .req            (req),
      .req_free       (req_free),
      .wdata_valid    (wdata_valid),
      .wdata_tag      (wdata_tag),
      .wdata_beat     (wdata_beat),
      .wdata_mask     (wdata_mask),
      .wdata_accept   (wdata_accept),
      .lookup_valid   (lookup_valid),
      .lookup_ready   (lookup_ready),
      .lookup_line    (lookup_line),
      .lookup_slot    (lookup_slot),
      .answer_valid   (answer_valid),
      .answer_slot    (answer_slot),
      .answer_park    (answer_park),
      .flip_release   (flip_release),
      .read_valid     (read_valid),
      .read_ready     (read_ready),
      .read_line      (read_line),
      .read_tag       (read_tag),
      .read_slot      (read_slot),
      .read_outside   (read_outside),
      .read_done      (read_done),
      .read_done_slot (read_done_slot),
      .write_valid    (write_valid),
      .write_ready    (write_ready),
      .write_line     (write_line),
      .write_tag      (write_tag),
      .write_slot     (write_slot),
      .write_done     (write_done),
      .write_done_slot(write_done_slot),
      .grant_ack_valid(grant_ack_valid),
      .grant_ack_ready(grant_ack_ready),
      .rsp_valid      (rsp_valid),
      .rsp_ready      (rsp_ready),
      .rsp            (rsp),
      .err_valid      (err_valid),
      .err_line       (err_line),
      .err_taken      (err_taken)
  );

endmodule
