module sea_port_wrob_formal
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter  int unsigned BURSTS  = 4,
    parameter  int unsigned STORES  = 4,
    localparam int unsigned BURST_W = (BURSTS > 1) ? $clog2(BURSTS) : 1,
    localparam int unsigned STORE_W = (STORES > 1) ? $clog2(STORES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                alloc_valid,
    input logic [AXI_ID_W-1:0] alloc_id,

    input logic                       line_valid,
    input logic      [   BURST_W-1:0] line_burst,
    input axi_resp_e                  line_resp,
    input logic                       line_close,
    input logic                       line_new,
    input logic                       line_merge,
    input logic      [   STORE_W-1:0] line_merge_slot,
    input logic                       line_merge_joined,
    input logic                       line_amo,
    input logic      [  AXI_ID_W-1:0] line_amo_id,
    input logic      [LINE_OFF_W-1:0] line_amo_offset,
    input logic                       line_amo_wide,

    input logic               lookup_valid,
    input logic [STORE_W-1:0] lookup_slot,
    input logic               arrive_valid,
    input logic [STORE_W-1:0] arrive_slot,
    input logic [ BEAT_W-1:0] arrive_data,

    input logic                    done_valid,
    input logic      [STORE_W-1:0] done_slot,
    input axi_resp_e               done_resp,

    input logic s_axi_bready
);

  logic                     alloc_ready;
  logic      [ BURST_W-1:0] alloc_burst;
  logic                     store_ready;
  logic      [ STORE_W-1:0] store_slot;
  logic                     amo_valid;
  amo_beat_t                amo_beat;
  logic                     release_valid;
  logic      [ BURST_W-1:0] release_burst;
  logic                     s_axi_bvalid;
  logic      [AXI_ID_W-1:0] s_axi_bid;
  logic      [         1:0] s_axi_bresp;
  logic                     reset_seen = 1'b0;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  starts_in_reset :
  assume property (@(posedge clk) reset_seen || !rst_n);

  sea_port_wrob #(
      .BURSTS(BURSTS),
      .STORES(STORES)
  ) u_wrob (
      .clk              (clk),
      .rst_n            (rst_n),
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

  bind sea_port_wrob sea_port_wrob_formal_checker #(
      .BURSTS       (BURSTS),
      .STORES       (STORES),
      .ASSUME_INPUTS(1'b1)
  ) u_formal_checker (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (alloc_valid),
      .alloc_ready      (alloc_ready),
      .alloc_burst      (alloc_burst),
      .alloc_id         (alloc_id),
      .store_ready      (store_ready),
      .store_slot       (store_slot),
      .line_valid       (line_valid),
      .line_burst       (line_burst),
      .line_close       (line_close),
      .line_new         (line_new),
      .line_merge       (line_merge),
      .line_merge_slot  (line_merge_slot),
      .line_merge_joined(line_merge_joined),
      .line_amo         (line_amo),
      .line_amo_id      (line_amo_id),
      .lookup_valid     (lookup_valid),
      .lookup_slot      (lookup_slot),
      .done_valid       (done_valid),
      .done_slot        (done_slot),
      .pending          (pending),
      .amo_valid        (amo_valid),
      .amo_id           (amo_beat.id),
      .release_valid    (release_valid),
      .release_burst    (release_burst)
  );

endmodule
