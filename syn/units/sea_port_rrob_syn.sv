module sea_port_rrob_syn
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
    localparam int unsigned STORE_W      = (STORE_SLOTS > 1) ? $clog2(STORE_SLOTS) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          alloc_ready,
    output logic      [       SLOT_W-1:0] alloc_slot,
    input  logic                          alloc_valid,
    input  logic      [     AXI_ID_W-1:0] alloc_id,
    input  logic      [   LINE_OFF_W-1:0] alloc_offset,
    input  logic      [              2:0] alloc_size,
    input  logic      [ BEAT_COUNT_W-1:0] alloc_beats,
    input  logic      [   LINE_OFF_W-1:0] alloc_wrap,
    input  logic                          alloc_last,
    input  logic                          alloc_first,
    input  logic      [      ORDER_W-1:0] alloc_order,
    input  logic                          alloc_local,
    input  logic                          alloc_keep,
    input  logic                          alloc_reuse,
    input  logic      [       SLOT_W-1:0] alloc_reuse_slot,
    input  axi_resp_e                     alloc_resp,
    input  logic                          issued_valid,
    input  logic      [       SLOT_W-1:0] issued_slot,
    input  logic                          local_issued_valid,
    input  logic      [       SLOT_W-1:0] local_issued_slot,
    input  logic      [ORDER_ENTRIES-1:0] burst_clear,
    input  logic                          write_valid,
    input  logic      [       SLOT_W-1:0] write_slot,
    input  logic                          write_beat,
    input  logic      [       BEAT_W-1:0] write_data,
    input  logic                          fill_valid,
    input  logic      [       SLOT_W-1:0] fill_slot,
    input  logic                          fill_last,
    input  axi_resp_e                     fill_resp,
    input  logic                          amo_valid,
    input  amo_beat_t                     amo_beat,
    input  logic                          local_valid,
    output logic                          local_ready,
    input  amo_beat_t                     local_beat,
    output logic                          amo_sent,
    output logic                          release_valid,
    output logic      [       SLOT_W-1:0] release_slot,
    output logic                          s_axi_rvalid,
    input  logic                          s_axi_rready,
    output logic      [     AXI_ID_W-1:0] s_axi_rid,
    output logic      [   AXI_DATA_W-1:0] s_axi_rdata,
    output logic      [              1:0] s_axi_rresp,
    output logic                          s_axi_rlast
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

  sea_port_rrob #(
      .SLOTS    (READ_SLOTS),
      .AMO_SLOTS(AMO_SLOTS)
  ) u_rrob (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .alloc_ready       (alloc_ready),
      .alloc_slot        (alloc_slot),
      .alloc_valid       (alloc_valid),
      .alloc_id          (alloc_id),
      .alloc_offset      (alloc_offset),
      .alloc_size        (alloc_size),
      .alloc_beats       (alloc_beats),
      .alloc_wrap        (alloc_wrap),
      .alloc_last        (alloc_last),
      .alloc_first       (alloc_first),
      .alloc_order       (alloc_order),
      .alloc_local       (alloc_local),
      .alloc_keep        (alloc_keep),
      .alloc_reuse       (alloc_reuse),
      .alloc_reuse_slot  (alloc_reuse_slot),
      .alloc_resp        (alloc_resp),
      .issued_valid      (issued_valid),
      .issued_slot       (issued_slot),
      .local_issued_valid(local_issued_valid),
      .local_issued_slot (local_issued_slot),
      .burst_clear       (burst_clear),
      .write_valid       (write_valid),
      .write_slot        (write_slot),
      .write_beat        (write_beat),
      .write_data        (write_data),
      .fill_valid        (fill_valid),
      .fill_slot         (fill_slot),
      .fill_last         (fill_last),
      .fill_resp         (fill_resp),
      .amo_valid         (amo_valid),
      .amo_beat          (amo_beat),
      .local_valid       (local_valid),
      .local_ready       (local_ready),
      .local_beat        (local_beat),
      .amo_sent          (amo_sent),
      .release_valid     (release_valid),
      .release_slot      (release_slot),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast)
  );

endmodule
