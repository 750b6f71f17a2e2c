module sea_port_enq_syn
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter  int unsigned BANKS        = 2,
    localparam int unsigned PORT_INDEX   = 0,
    localparam int unsigned READ_SLOTS   = 32,
    localparam int unsigned WRITE_BURSTS = 16,
    localparam int unsigned STORE_SLOTS  = 32,
    localparam int unsigned QUEUE_DEPTH  = 4,
    localparam int unsigned HOLD_DEPTH   = 2,
    localparam int unsigned AMO_SLOTS    = 4,
    localparam int unsigned SLOT_W       = (READ_SLOTS > 1) ? $clog2(READ_SLOTS) : 1,
    localparam int unsigned BURST_W      = (WRITE_BURSTS > 1) ? $clog2(WRITE_BURSTS) : 1,
    localparam int unsigned STORE_W      = (STORE_SLOTS > 1) ? $clog2(STORE_SLOTS) : 1,
    localparam int unsigned BANK_W       = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            read_valid,
    output logic                            read_ready,
    input  read_line_t                      read_line,
    output logic        [  LINE_ADDR_W-1:0] read_query_line,
    output logic        [      ORDER_W-1:0] read_query_order,
    input  logic        [ORDER_ENTRIES-1:0] read_blockers,
    input  logic        [ORDER_ENTRIES-1:0] write_finished,
    output logic                            read_push_valid,
    output read_line_t                      read_push,
    input  logic                            write_valid,
    output logic                            write_ready,
    input  write_line_t                     write_line,
    input  logic        [   LINE_BYTES-1:0] write_mask,
    input  logic        [       LINE_W-1:0] write_data,
    input  logic                            write_blocked,
    input  logic                            store_ready,
    input  logic        [      STORE_W-1:0] store_slot,
    output logic                            line_valid,
    output logic        [      BURST_W-1:0] line_burst,
    output axi_resp_e                       line_resp,
    output logic                            line_close,
    output logic                            line_new,
    output logic                            line_merge,
    output logic        [      STORE_W-1:0] line_merge_slot,
    output logic                            line_merge_joined,
    output logic                            line_amo,
    output logic        [     AXI_ID_W-1:0] line_amo_id,
    output logic        [   LINE_OFF_W-1:0] line_amo_offset,
    output logic                            line_amo_wide,
    output logic                            local_valid,
    input  logic                            local_ready,
    output amo_beat_t                       local_beat,
    output logic        [        BANKS-1:0] issue_valid,
    input  logic        [        BANKS-1:0] issue_ready,
    output bank_req_t   [        BANKS-1:0] issue_req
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

  sea_port_enq #(
      .PORT_INDEX (PORT_INDEX),
      .BANKS      (BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .HOLD_DEPTH (HOLD_DEPTH),
      .BURST_W    (BURST_W),
      .STORES     (STORE_SLOTS)
  ) u_enq (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .read_valid       (read_valid),
      .read_ready       (read_ready),
      .read_line        (read_line),
      .read_query_line  (read_query_line),
      .read_query_order (read_query_order),
      .read_blockers    (read_blockers),
      .write_finished   (write_finished),
      .read_push_valid  (read_push_valid),
      .read_push        (read_push),
      .write_valid      (write_valid),
      .write_ready      (write_ready),
      .write_line       (write_line),
      .write_mask       (write_mask),
      .write_data       (write_data),
      .write_blocked    (write_blocked),
      .store_ready      (store_ready),
      .store_slot       (store_slot),
      .line_valid       (line_valid),
      .line_burst       (line_burst),
      .line_resp        (line_resp),
      .line_close       (line_close),
      .line_new         (line_new),
      .line_merge       (line_merge),
      .line_merge_slot  (line_merge_slot),
      .line_merge_joined(line_merge_joined),
      .line_amo         (line_amo),
      .line_amo_id      (line_amo_id),
      .line_amo_offset  (line_amo_offset),
      .line_amo_wide    (line_amo_wide),
      .local_valid      (local_valid),
      .local_ready      (local_ready),
      .local_beat       (local_beat),
      .issue_valid      (issue_valid),
      .issue_ready      (issue_ready),
      .issue_req        (issue_req)
  );

endmodule
