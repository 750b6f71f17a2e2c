module sea_port_order_syn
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
    input  logic                        clk,
    input  logic                        rst_n,
    input  window_t                     host_window,
    input  window_t                     dev_window,
    input  logic                        read_take,
    input  logic    [       ADDR_W-1:0] read_addr,
    input  logic    [              7:0] read_len,
    input  logic    [              2:0] read_size,
    input  logic    [              1:0] read_burst,
    output logic                        read_room,
    output logic    [      ORDER_W-1:0] read_index,
    input  logic                        write_take,
    input  logic    [       ADDR_W-1:0] write_addr,
    input  logic    [              7:0] write_len,
    input  logic    [              2:0] write_size,
    input  logic    [              1:0] write_burst,
    output logic                        write_room,
    output logic    [      ORDER_W-1:0] write_index,
    output logic    [ORDER_ENTRIES-1:0] read_in_window,
    output logic    [ORDER_ENTRIES-1:0] write_in_window,
    input  logic    [  LINE_ADDR_W-1:0] read_query_line,
    input  logic    [      ORDER_W-1:0] read_query_order,
    output logic    [ORDER_ENTRIES-1:0] read_blockers,
    output logic    [ORDER_ENTRIES-1:0] write_finished,
    output logic    [ORDER_ENTRIES-1:0] read_clear,
    input  logic    [      ORDER_W-1:0] write_query_order,
    output logic                        write_blocked,
    input  logic                        read_done_valid,
    input  logic    [      ORDER_W-1:0] read_done_order,
    input  logic                        read_local_done_valid,
    input  logic    [      ORDER_W-1:0] read_local_done_order,
    input  logic                        write_done_valid,
    input  logic    [      ORDER_W-1:0] write_done_order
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

  sea_port_order u_order (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .host_window          (host_window),
      .dev_window           (dev_window),
      .read_take            (read_take),
      .read_addr            (read_addr),
      .read_len             (read_len),
      .read_size            (read_size),
      .read_burst           (read_burst),
      .read_room            (read_room),
      .read_index           (read_index),
      .write_take           (write_take),
      .write_addr           (write_addr),
      .write_len            (write_len),
      .write_size           (write_size),
      .write_burst          (write_burst),
      .write_room           (write_room),
      .write_index          (write_index),
      .read_in_window       (read_in_window),
      .write_in_window      (write_in_window),
      .read_query_line      (read_query_line),
      .read_query_order     (read_query_order),
      .read_blockers        (read_blockers),
      .write_finished       (write_finished),
      .read_clear           (read_clear),
      .write_query_order    (write_query_order),
      .write_blocked        (write_blocked),
      .read_done_valid      (read_done_valid),
      .read_done_order      (read_done_order),
      .read_local_done_valid(read_local_done_valid),
      .read_local_done_order(read_local_done_order),
      .write_done_valid     (write_done_valid),
      .write_done_order     (write_done_order)
  );

endmodule
