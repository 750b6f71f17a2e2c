module sea_port_order
  import sea_pkg::*;
  import sea_port_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input window_t host_window,
    input window_t dev_window,

    // read address handshakes
    input  logic               read_take,
    input  logic [ ADDR_W-1:0] read_addr,
    input  logic [        7:0] read_len,
    input  logic [        2:0] read_size,
    input  logic [        1:0] read_burst,
    output logic               read_room,
    output logic [ORDER_W-1:0] read_index,

    // write address handshakes
    input  logic               write_take,
    input  logic [ ADDR_W-1:0] write_addr,
    input  logic [        7:0] write_len,
    input  logic [        2:0] write_size,
    input  logic [        1:0] write_burst,
    output logic               write_room,
    output logic [ORDER_W-1:0] write_index,

    // window verdict of each burst, from the second cycle after its handshake
    output logic [ORDER_ENTRIES-1:0] read_in_window,
    output logic [ORDER_ENTRIES-1:0] write_in_window,

    // bursts of the lines at the bank queue inputs
    input  logic [ORDER_W-1:0] read_query_order,
    output logic               read_blocked,
    input  logic [ORDER_W-1:0] write_query_order,
    output logic               write_blocked,

    // last line of a burst queued or handled in the port
    input logic               read_done_valid,
    input logic [ORDER_W-1:0] read_done_order,
    input logic               read_local_done_valid,
    input logic [ORDER_W-1:0] read_local_done_order,
    input logic               write_done_valid,
    input logic [ORDER_W-1:0] write_done_order
);

  window_t                                         host_window_before;
  window_t                                         dev_window_before;
  logic    [          PAGE_W:0]                    dev_end;

  logic    [ ORDER_ENTRIES-1:0]                    read_done;
  logic    [ ORDER_ENTRIES-1:0]                    write_done;
  logic    [ ORDER_ENTRIES-1:0]                    read_live;
  logic    [ ORDER_ENTRIES-1:0]                    write_live;
  // verilator lint_off UNUSEDSIGNAL
  // watched by the bound checker
  logic    [ ORDER_ENTRIES-1:0]                    read_known;
  logic    [ ORDER_ENTRIES-1:0]                    write_known;
  // verilator lint_on UNUSEDSIGNAL
  logic    [ ORDER_ENTRIES-1:0]                    read_overlap;
  logic    [ ORDER_ENTRIES-1:0]                    write_overlap;
  logic    [ ORDER_ENTRIES-1:0]                    read_new;
  logic    [ ORDER_ENTRIES-1:0]                    write_new;

  // lines of the bursts at the queue inputs
  logic                                            read_look_known;
  logic    [        PAGE_W-1:0]                    read_look_page;
  logic    [LINE_IN_PAGE_W-1:0]                    read_look_first;
  logic    [LINE_IN_PAGE_W-1:0]                    read_look_last;
  logic                                            write_look_known;
  logic    [        PAGE_W-1:0]                    write_look_page;
  logic    [LINE_IN_PAGE_W-1:0]                    write_look_first;
  logic    [LINE_IN_PAGE_W-1:0]                    write_look_last;

  // opposite-direction bursts each entry must not pass
  logic    [ ORDER_ENTRIES-1:0][ORDER_ENTRIES-1:0] older_writes;
  logic    [ ORDER_ENTRIES-1:0][ORDER_ENTRIES-1:0] older_reads;

  // the window a handshake saw, for the capture a cycle later; device memory ends 64 GiB
  // above the device window base
  assign dev_end = (PAGE_W + 1)'(dev_window.base) + (PAGE_W + 1)'(1 << DEV_PAGES_W);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_window_before <= '0;
      dev_window_before  <= '0;
    end else begin
      host_window_before <= host_window;
      dev_window_before.base <= dev_window.base;
      dev_window_before.limit <= ((PAGE_W + 1)'(dev_window.limit) > dev_end)
                               ? PAGE_W'(dev_end) : dev_window.limit;
    end
  end

  assign read_done = ((read_done_valid ? ORDER_ENTRIES'(1) : '0) << read_done_order)
                   | ((read_local_done_valid ? ORDER_ENTRIES'(1) : '0) << read_local_done_order);
  assign write_done = (write_done_valid ? ORDER_ENTRIES'(1) : '0) << write_done_order;

  sea_port_order_table u_read_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .host_window(host_window_before),
      .dev_window (dev_window_before),
      .take       (read_take),
      .addr       (read_addr),
      .len        (read_len),
      .size       (read_size),
      .burst      (read_burst),
      .room       (read_room),
      .index      (read_index),
      .done       (read_done),
      .live       (read_live),
      .known      (read_known),
      .in_window  (read_in_window),
      .look_index (read_query_order),
      .look_known (read_look_known),
      .look_page  (read_look_page),
      .look_first (read_look_first),
      .look_last  (read_look_last),
      .query_any  (!write_look_known),
      .query_page (write_look_page),
      .query_first(write_look_first),
      .query_last (write_look_last),
      .overlap    (read_overlap)
  );

  sea_port_order_table u_write_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .host_window(host_window_before),
      .dev_window (dev_window_before),
      .take       (write_take),
      .addr       (write_addr),
      .len        (write_len),
      .size       (write_size),
      .burst      (write_burst),
      .room       (write_room),
      .index      (write_index),
      .done       (write_done),
      .live       (write_live),
      .known      (write_known),
      .in_window  (write_in_window),
      .look_index (write_query_order),
      .look_known (write_look_known),
      .look_page  (write_look_page),
      .look_first (write_look_first),
      .look_last  (write_look_last),
      .query_any  (!read_look_known),
      .query_page (read_look_page),
      .query_first(read_look_first),
      .query_last (read_look_last),
      .overlap    (write_overlap)
  );

  // an aw in the same cycle as an ar counts as the earlier
  assign read_new  = (read_take ? ORDER_ENTRIES'(1) : '0) << read_index;
  assign write_new = (write_take ? ORDER_ENTRIES'(1) : '0) << write_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_writes <= '0;
      older_reads  <= '0;
    end else begin
      for (int i = 0; i < ORDER_ENTRIES; i++) begin
        if (read_new[i]) begin
          older_writes[i] <= (write_live & ~write_done) | write_new;
        end else begin
          older_writes[i] <= older_writes[i] & ~write_done;
        end
        if (write_new[i]) begin
          older_reads[i] <= read_live & ~read_done;
        end else begin
          older_reads[i] <= older_reads[i] & ~read_done;
        end
      end
    end
  end

  // a burst waits at its first line until no earlier burst of the other direction meets any of
  // its lines. A read burst held after its first line keeps r open and blocks the r beats of
  // atomics, and the earlier write can be waiting behind an atomic for that r room.
  assign read_blocked  = (older_writes[read_query_order] & write_overlap) != '0;
  assign write_blocked = (older_reads[write_query_order] & read_overlap) != '0;

endmodule
