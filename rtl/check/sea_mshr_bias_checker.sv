module sea_mshr_bias_checker
  import sea_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                                         fifo_push,
    input logic                                         pick_victim,
    input logic [$clog2(ENTRIES > 1 ? ENTRIES : 2)-1:0] mshr_send_index,
    input logic [                          ENTRIES-1:0] bias_host,
    input logic [                          ENTRIES-1:0] entry_device,
    input logic [                          ENTRIES-1:0] window,
    input logic [                          ENTRIES-1:0] marked,
    input logic [                          ENTRIES-1:0] resend,
    input logic                                         read_valid,
    input logic                                         read_ready,
    input logic [$clog2(ENTRIES > 1 ? ENTRIES : 2)-1:0] read_index,
    input logic                                         lookup_valid,
    input logic                                         lookup_ready,
    input logic [$clog2(ENTRIES > 1 ? ENTRIES : 2)-1:0] lookup_index
);

  // a miss goes to the home only under host bias, and while a flip holds its page only again
  // after a retry
  link_request_host_bias :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && !pick_victim |-> bias_host[mshr_send_index]);

  link_request_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && !pick_victim |-> !marked[mshr_send_index] || resend[mshr_send_index]);

  // a device memory read is only for a device-bias entry, and a lookup for a window entry
  read_device_bias :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> entry_device[read_index] && window[read_index]);

  lookup_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> window[lookup_index]);

  // an offer starts only on a page no flip marks
  read_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !$past(
      read_valid && !read_ready
  ) |-> !marked[read_index]);

  lookup_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !$past(
      lookup_valid && !lookup_ready
  ) |-> !marked[lookup_index]);

  // an offer stays until taken, a mark on its page included
  read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_ready |=> read_valid && $stable(
      read_index
  ));

  lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup_index
  ));

endmodule
