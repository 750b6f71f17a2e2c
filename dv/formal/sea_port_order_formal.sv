module sea_port_order_formal
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    // pages told apart in the proof; the tables compare the low page bits only
    parameter int unsigned PAGE_BITS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                            read_take,
    input logic [PAGE_BITS+PAGE_OFF_W-1:0] read_addr,
    input logic [                     7:0] read_len,
    input logic [                     2:0] read_size,
    input logic [                     1:0] read_burst,
    input logic                            write_take,
    input logic [PAGE_BITS+PAGE_OFF_W-1:0] write_addr,
    input logic [                     7:0] write_len,
    input logic [                     2:0] write_size,
    input logic [                     1:0] write_burst,

    input logic [PAGE_BITS+PAGE_OFF_W-LINE_OFF_W-1:0] read_query_line,
    input logic [                        ORDER_W-1:0] read_query_order,
    input logic [                        ORDER_W-1:0] write_query_order,

    input logic               read_done_valid,
    input logic [ORDER_W-1:0] read_done_order,
    input logic               read_local_done_valid,
    input logic [ORDER_W-1:0] read_local_done_order,
    input logic               write_done_valid,
    input logic [ORDER_W-1:0] write_done_order
);

  logic                     read_room;
  logic [      ORDER_W-1:0] read_index;
  logic                     write_room;
  logic [      ORDER_W-1:0] write_index;
  logic [ORDER_ENTRIES-1:0] read_in_window;
  logic [ORDER_ENTRIES-1:0] write_in_window;
  logic [ORDER_ENTRIES-1:0] read_blockers;
  logic [ORDER_ENTRIES-1:0] write_finished;
  logic [ORDER_ENTRIES-1:0] read_clear;
  logic                     write_blocked;
  logic                     reset_seen = 1'b0;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  starts_in_reset :
  assume property (@(posedge clk) reset_seen || !rst_n);

  // the windows only set the window verdicts, which no property reads
  sea_port_order u_order (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_window          ('0),
      .dev_window           ('0),
      .read_take            (read_take),
      .read_addr            (ADDR_W'(read_addr)),
      .read_len             (read_len),
      .read_size            (read_size),
      .read_burst           (read_burst),
      .read_room            (read_room),
      .read_index           (read_index),
      .write_take           (write_take),
      .write_addr           (ADDR_W'(write_addr)),
      .write_len            (write_len),
      .write_size           (write_size),
      .write_burst          (write_burst),
      .write_room           (write_room),
      .write_index          (write_index),
      .read_in_window       (read_in_window),
      .write_in_window      (write_in_window),
      .read_query_line      (LINE_ADDR_W'(read_query_line)),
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

  bind sea_port_order sea_port_order_formal_checker #(
      .ASSUME_INPUTS(1'b1)
  ) u_formal_checker (
      .clk                  (clk),
      .rst_n                (rst_n),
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
      .read_query_line      (read_query_line),
      .read_query_order     (read_query_order),
      .read_blockers        (read_blockers),
      .read_clear           (read_clear),
      .write_query_order    (write_query_order),
      .write_blocked        (write_blocked),
      .read_done_valid      (read_done_valid),
      .read_done_order      (read_done_order),
      .read_local_done_valid(read_local_done_valid),
      .read_local_done_order(read_local_done_order),
      .write_done_valid     (write_done_valid),
      .write_done_order     (write_done_order),
      .table_read_live      (read_live),
      .table_write_live     (write_live),
      .table_read_known     (read_known),
      .table_write_known    (write_known),
      .table_read_page      (read_page),
      .table_read_first     (read_first),
      .table_read_last      (read_last),
      .table_write_page     (write_page),
      .table_write_first    (write_first),
      .table_write_last     (write_last),
      .read_fresh_valid     (read_fresh_valid),
      .read_fresh_index     (read_fresh_index),
      .read_fresh_page      (read_fresh_page),
      .read_fresh_first     (read_fresh_first),
      .read_fresh_last      (read_fresh_last),
      .write_fresh_valid    (write_fresh_valid),
      .write_fresh_index    (write_fresh_index),
      .write_fresh_page     (write_fresh_page),
      .write_fresh_first    (write_fresh_first),
      .write_fresh_last     (write_fresh_last),
      .older_writes         (older_writes),
      .older_reads          (older_reads),
      .burst_blockers       (burst_blockers)
  );

endmodule
