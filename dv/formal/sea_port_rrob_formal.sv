module sea_port_rrob_formal
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter  int unsigned SLOTS  = 4,
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                         alloc_valid,
    input logic      [    AXI_ID_W-1:0] alloc_id,
    input logic      [  LINE_OFF_W-1:0] alloc_offset,
    input logic      [             2:0] alloc_size,
    input logic      [BEAT_COUNT_W-1:0] alloc_beats,
    input logic      [  LINE_OFF_W-1:0] alloc_wrap,
    input logic                         alloc_last,
    input logic                         alloc_first,
    input logic      [     ORDER_W-1:0] alloc_order,
    input logic                         alloc_local,
    input axi_resp_e                    alloc_resp,

    input logic                     issued_valid,
    input logic [       SLOT_W-1:0] issued_slot,
    input logic                     local_issued_valid,
    input logic [       SLOT_W-1:0] local_issued_slot,
    input logic [ORDER_ENTRIES-1:0] burst_clear,

    input logic              write_valid,
    input logic [SLOT_W-1:0] write_slot,
    input logic              write_beat,
    input logic [BEAT_W-1:0] write_data,

    input logic                   fill_valid,
    input logic      [SLOT_W-1:0] fill_slot,
    input logic                   fill_last,
    input axi_resp_e              fill_resp,

    input logic      amo_valid,
    input amo_beat_t amo_beat,
    input logic      local_valid,
    input amo_beat_t local_beat,

    input logic s_axi_rready
);

  logic                  alloc_ready;
  logic [    SLOT_W-1:0] alloc_slot;
  logic                  local_ready;
  logic                  amo_sent;
  logic                  release_valid;
  logic [    SLOT_W-1:0] release_slot;
  logic                  s_axi_rvalid;
  logic [  AXI_ID_W-1:0] s_axi_rid;
  logic [AXI_DATA_W-1:0] s_axi_rdata;
  logic [           1:0] s_axi_rresp;
  logic                  s_axi_rlast;
  logic                  reset_seen = 1'b0;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  starts_in_reset :
  assume property (@(posedge clk) reset_seen || !rst_n);

  sea_port_rrob #(
      .SLOTS    (SLOTS),
      .AMO_SLOTS(2)
  ) u_rrob (
      .clk               (clk),
      .rst_n             (rst_n),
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
      // a wrap burst that comes back to its first line keeps and reuses a slot; the proof
      // leaves that case to simulation
      .alloc_keep        (1'b0),
      .alloc_reuse       (1'b0),
      .alloc_first_slot  ('0),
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

  bind sea_port_rrob sea_port_rrob_formal_checker #(
      .SLOTS        (SLOTS),
      .ASSUME_INPUTS(1'b1)
  ) u_formal_checker (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .alloc_ready  (alloc_ready),
      .alloc_slot   (alloc_slot),
      .alloc_id     (alloc_id),
      .fill_valid   (fill_valid),
      .fill_slot    (fill_slot),
      .issue        (issue),
      .seq_slot     (seq_slot),
      .release_valid(release_valid),
      .release_slot (release_slot),
      .beat_pop     (beat_pop),
      .s_axi_rid    (s_axi_rid)
  );

endmodule
