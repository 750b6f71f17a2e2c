module sea_port_ar_syn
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
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           enable,
    input  logic                           s_axi_arvalid,
    output logic                           s_axi_arready,
    input  logic       [     AXI_ID_W-1:0] s_axi_arid,
    input  logic       [   AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic       [              7:0] s_axi_arlen,
    input  logic       [              2:0] s_axi_arsize,
    input  logic       [              1:0] s_axi_arburst,
    input  logic       [     ARUSER_W-1:0] s_axi_aruser,
    input  logic                           order_room,
    input  logic       [      ORDER_W-1:0] order_index,
    input  logic       [ORDER_ENTRIES-1:0] order_in_window,
    output logic                           local_done_valid,
    output logic       [      ORDER_W-1:0] local_done_order,
    input  logic                           alloc_ready,
    input  logic       [       SLOT_W-1:0] alloc_slot,
    output logic                           alloc_valid,
    output logic       [     AXI_ID_W-1:0] alloc_id,
    output logic       [   LINE_OFF_W-1:0] alloc_offset,
    output logic       [              2:0] alloc_size,
    output logic       [ BEAT_COUNT_W-1:0] alloc_beats,
    output logic       [   LINE_OFF_W-1:0] alloc_wrap,
    output logic                           alloc_last,
    output logic                           alloc_first,
    output logic       [      ORDER_W-1:0] alloc_order,
    output logic                           alloc_local,
    output logic                           alloc_keep,
    output logic                           alloc_reuse,
    output logic       [       SLOT_W-1:0] alloc_reuse_slot,
    output axi_resp_e                      alloc_resp,
    output logic                           local_issued_valid,
    output logic       [        TXN_W-1:0] local_issued_first,
    output logic                           line_valid,
    input  logic                           line_ready,
    output read_line_t                     line_out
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

  sea_port_ar #(
      .SLOT_W(SLOT_W)
  ) u_ar (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .enable            (enable),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_aruser      (s_axi_aruser),
      .order_room        (order_room),
      .order_index       (order_index),
      .order_in_window   (order_in_window),
      .local_done_valid  (local_done_valid),
      .local_done_order  (local_done_order),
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
      .local_issued_valid(local_issued_valid),
      .local_issued_first(local_issued_first),
      .line_valid        (line_valid),
      .line_ready        (line_ready),
      .line_out          (line_out)
  );

endmodule
