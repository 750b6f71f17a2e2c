module sea_port_aw_syn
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
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            enable,
    input  logic                            s_axi_awvalid,
    output logic                            s_axi_awready,
    input  logic        [     AXI_ID_W-1:0] s_axi_awid,
    input  logic        [   AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic        [              7:0] s_axi_awlen,
    input  logic        [              2:0] s_axi_awsize,
    input  logic        [              1:0] s_axi_awburst,
    input  logic        [     AWUSER_W-1:0] s_axi_awuser,
    input  logic                            s_axi_wvalid,
    output logic                            s_axi_wready,
    input  logic        [   AXI_DATA_W-1:0] s_axi_wdata,
    input  logic        [   AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                            s_axi_wlast,
    input  logic                            order_room,
    input  logic        [      ORDER_W-1:0] order_index,
    input  logic        [ORDER_ENTRIES-1:0] order_in_window,
    input  logic                            alloc_ready,
    input  logic        [      BURST_W-1:0] alloc_burst,
    output logic                            alloc_valid,
    output logic        [     AXI_ID_W-1:0] alloc_id,
    input  logic                            amo_sent,
    output logic                            beat_taken,
    output logic                            beat_last,
    output logic                            beat_wlast,
    output logic                            line_valid,
    input  logic                            line_ready,
    output write_line_t                     line_out,
    output logic        [   LINE_BYTES-1:0] line_mask,
    output logic        [       LINE_W-1:0] line_data,
    output logic                            hint_valid,
    input  logic                            hint_ready,
    output logic        [   AXI_DATA_W-1:0] hint_descriptor,
    output logic        [  STREAM_ID_W-1:0] hint_stream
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

  sea_port_aw #(
      .BURST_W  (BURST_W),
      .AMO_SLOTS(AMO_SLOTS)
  ) u_aw (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .enable         (enable),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awuser   (s_axi_awuser),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .order_room     (order_room),
      .order_index    (order_index),
      .order_in_window(order_in_window),
      .alloc_ready    (alloc_ready),
      .alloc_burst    (alloc_burst),
      .alloc_valid    (alloc_valid),
      .alloc_id       (alloc_id),
      .amo_sent       (amo_sent),
      .beat_taken     (beat_taken),
      .beat_last      (beat_last),
      .beat_wlast     (beat_wlast),
      .line_valid     (line_valid),
      .line_ready     (line_ready),
      .line_out       (line_out),
      .line_mask      (line_mask),
      .line_data      (line_data),
      .hint_valid     (hint_valid),
      .hint_ready     (hint_ready),
      .hint_descriptor(hint_descriptor),
      .hint_stream    (hint_stream)
  );

endmodule
