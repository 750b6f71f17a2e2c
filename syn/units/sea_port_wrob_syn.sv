module sea_port_wrob_syn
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
    input  logic                       clk,
    input  logic                       rst_n,
    output logic                       alloc_ready,
    output logic      [   BURST_W-1:0] alloc_burst,
    input  logic                       alloc_valid,
    input  logic      [  AXI_ID_W-1:0] alloc_id,
    output logic                       store_ready,
    output logic      [   STORE_W-1:0] store_slot,
    input  logic                       line_valid,
    input  logic      [   BURST_W-1:0] line_burst,
    input  axi_resp_e                  line_resp,
    input  logic                       line_close,
    input  logic                       line_new,
    input  logic                       line_merge,
    input  logic      [   STORE_W-1:0] line_merge_slot,
    input  logic                       line_merge_joined,
    input  logic                       line_amo,
    input  logic      [  AXI_ID_W-1:0] line_amo_id,
    input  logic      [LINE_OFF_W-1:0] line_amo_offset,
    input  logic                       line_amo_wide,
    input  logic                       lookup_valid,
    input  logic      [   STORE_W-1:0] lookup_slot,
    input  logic                       arrive_valid,
    input  logic      [   STORE_W-1:0] arrive_slot,
    input  logic      [    BEAT_W-1:0] arrive_data,
    input  logic                       done_valid,
    input  logic      [   STORE_W-1:0] done_slot,
    input  axi_resp_e                  done_resp,
    output logic                       amo_valid,
    output amo_beat_t                  amo_beat,
    output logic                       release_valid,
    output logic      [   BURST_W-1:0] release_burst,
    output logic                       s_axi_bvalid,
    input  logic                       s_axi_bready,
    output logic      [  AXI_ID_W-1:0] s_axi_bid,
    output logic      [           1:0] s_axi_bresp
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

  sea_port_wrob #(
      .BURSTS(WRITE_BURSTS),
      .STORES(STORE_SLOTS)
  ) u_wrob (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .alloc_ready      (alloc_ready),
      .alloc_burst      (alloc_burst),
      .alloc_valid      (alloc_valid),
      .alloc_id         (alloc_id),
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
      .lookup_valid     (lookup_valid),
      .lookup_slot      (lookup_slot),
      .arrive_valid     (arrive_valid),
      .arrive_slot      (arrive_slot),
      .arrive_data      (arrive_data),
      .done_valid       (done_valid),
      .done_slot        (done_slot),
      .done_resp        (done_resp),
      .amo_valid        (amo_valid),
      .amo_beat         (amo_beat),
      .release_valid    (release_valid),
      .release_burst    (release_burst),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp)
  );

endmodule
