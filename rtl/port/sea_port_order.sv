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

    // a read line, checked against the earlier writes that may touch its own line
    // verilator lint_off UNUSEDSIGNAL
    // pages are told apart by their low bits only
    input  logic [  LINE_ADDR_W-1:0] read_query_line,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [      ORDER_W-1:0] read_query_order,
    output logic [ORDER_ENTRIES-1:0] read_blockers,

    // write bursts whose last line has reached the queues this cycle
    output logic [ORDER_ENTRIES-1:0] write_finished,

    // read bursts that no earlier write may still hold
    output logic [ORDER_ENTRIES-1:0] read_clear,

    // write lines, checked against the earlier reads that may touch any line of the burst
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

  logic [ ORDER_ENTRIES-1:0]                     read_done;
  logic [ ORDER_ENTRIES-1:0]                     write_done;
  logic [ ORDER_ENTRIES-1:0]                     read_live;
  logic [ ORDER_ENTRIES-1:0]                     write_live;
  logic [ ORDER_ENTRIES-1:0]                     read_known;
  logic [ ORDER_ENTRIES-1:0]                     write_known;
  logic [ ORDER_ENTRIES-1:0]                     read_overlap;
  logic [ ORDER_ENTRIES-1:0]                     read_new;
  logic [ ORDER_ENTRIES-1:0]                     write_new;

  // lines each burst may touch
  logic [ ORDER_ENTRIES-1:0][    PAGE_TAG_W-1:0] read_page;
  logic [ ORDER_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] read_first;
  logic [ ORDER_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] read_last;
  logic [ ORDER_ENTRIES-1:0][    PAGE_TAG_W-1:0] write_page;
  logic [ ORDER_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] write_first;
  logic [ ORDER_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] write_last;
  logic                                          write_look_known;
  logic [ ORDER_ENTRIES-1:0]                     write_overlap;
  logic [    PAGE_TAG_W-1:0]                     query_page;
  logic [LINE_IN_PAGE_W-1:0]                     query_line_in_page;
  logic                                          read_fresh_valid;
  logic [       ORDER_W-1:0]                     read_fresh_index;
  logic [    PAGE_TAG_W-1:0]                     read_fresh_page;
  logic [LINE_IN_PAGE_W-1:0]                     read_fresh_first;
  logic [LINE_IN_PAGE_W-1:0]                     read_fresh_last;
  logic [ ORDER_ENTRIES-1:0]                     fresh_overlap;
  logic [ ORDER_ENTRIES-1:0][ ORDER_ENTRIES-1:0] burst_blockers;
  // verilator lint_off UNUSEDSIGNAL
  // write bursts need no set of their own
  logic                                          write_fresh_valid;
  logic [       ORDER_W-1:0]                     write_fresh_index;
  logic [    PAGE_TAG_W-1:0]                     write_fresh_page;
  logic [LINE_IN_PAGE_W-1:0]                     write_fresh_first;
  logic [LINE_IN_PAGE_W-1:0]                     write_fresh_last;
  // verilator lint_on UNUSEDSIGNAL

  // opposite-direction bursts each entry must not pass
  logic [ ORDER_ENTRIES-1:0][ ORDER_ENTRIES-1:0] older_writes;
  logic [ ORDER_ENTRIES-1:0][ ORDER_ENTRIES-1:0] older_reads;

  assign read_done = ((read_done_valid ? ORDER_ENTRIES'(1) : '0) << read_done_order)
                   | ((read_local_done_valid ? ORDER_ENTRIES'(1) : '0) << read_local_done_order);
  assign write_done = (write_done_valid ? ORDER_ENTRIES'(1) : '0) << write_done_order;

  sea_port_order_table u_read_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .host_window(host_window),
      .dev_window (dev_window),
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
      .entry_page (read_page),
      .entry_first(read_first),
      .entry_last (read_last),
      .fresh_valid(read_fresh_valid),
      .fresh_index(read_fresh_index),
      .fresh_page (read_fresh_page),
      .fresh_first(read_fresh_first),
      .fresh_last (read_fresh_last)
  );

  sea_port_order_table u_write_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .host_window(host_window),
      .dev_window (dev_window),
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
      .entry_page (write_page),
      .entry_first(write_first),
      .entry_last (write_last),
      .fresh_valid(write_fresh_valid),
      .fresh_index(write_fresh_index),
      .fresh_page (write_fresh_page),
      .fresh_first(write_fresh_first),
      .fresh_last (write_fresh_last)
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

  // a write burst waits at its first line until no earlier read burst may touch any of its
  // lines; a burst not captured yet may touch any line
  assign write_look_known = write_live[write_query_order] && write_known[write_query_order];

  always_comb begin
    for (int i = 0; i < ORDER_ENTRIES; i++) begin
      read_overlap[i] = read_live[i]
                     && (!read_known[i] || !write_look_known
                         || (read_page[i] == write_page[write_query_order]
                             && write_first[write_query_order] <= read_last[i]
                             && write_last[write_query_order] >= read_first[i]));
    end
  end

  assign write_blocked = (older_reads[write_query_order] & read_overlap) != '0;

  // a read line waits only for earlier write bursts that may touch that line
  assign query_page = read_query_line[LINE_IN_PAGE_W+:PAGE_TAG_W];
  assign query_line_in_page = read_query_line[LINE_IN_PAGE_W-1:0];

  always_comb begin
    for (int i = 0; i < ORDER_ENTRIES; i++) begin
      write_overlap[i] = write_live[i]
                      && (!write_known[i] || (write_page[i] == query_page
                                              && query_line_in_page >= write_first[i]
                                              && query_line_in_page <= write_last[i]));
    end
  end

  assign read_blockers  = older_writes[read_query_order] & write_overlap;
  assign write_finished = write_done;

  // earlier writes that may touch any line of a read burst, worked out once as the burst is
  // captured and dropped as they reach the queues; a burst whose set is empty can no longer
  // be held
  always_comb begin
    for (int i = 0; i < ORDER_ENTRIES; i++) begin
      fresh_overlap[i] = write_live[i]
                      && (!write_known[i] || (write_page[i] == read_fresh_page
                                              && read_fresh_first <= write_last[i]
                                              && read_fresh_last >= write_first[i]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_blockers <= '0;
    end else begin
      for (int i = 0; i < ORDER_ENTRIES; i++) begin
        if (read_new[i]) begin
          burst_blockers[i] <= '1;
        end else if (read_fresh_valid && read_fresh_index == ORDER_W'(i)) begin
          burst_blockers[i] <= older_writes[i] & fresh_overlap & ~write_done;
        end else begin
          burst_blockers[i] <= burst_blockers[i] & ~write_done;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ORDER_ENTRIES; i++) begin
      read_clear[i] = burst_blockers[i] == '0;
    end
  end

endmodule
