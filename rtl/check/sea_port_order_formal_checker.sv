module sea_port_order_formal_checker
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    // inputs are assumed in a proof and asserted in simulation
    parameter bit ASSUME_INPUTS = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic               read_take,
    input logic [ ADDR_W-1:0] read_addr,
    input logic [        7:0] read_len,
    input logic [        2:0] read_size,
    input logic [        1:0] read_burst,
    input logic               read_room,
    input logic [ORDER_W-1:0] read_index,

    input logic               write_take,
    input logic [ ADDR_W-1:0] write_addr,
    input logic [        7:0] write_len,
    input logic [        2:0] write_size,
    input logic [        1:0] write_burst,
    input logic               write_room,
    input logic [ORDER_W-1:0] write_index,

    input logic [  LINE_ADDR_W-1:0] read_query_line,
    input logic [      ORDER_W-1:0] read_query_order,
    input logic [ORDER_ENTRIES-1:0] read_blockers,
    input logic [ORDER_ENTRIES-1:0] read_clear,
    input logic [      ORDER_W-1:0] write_query_order,
    input logic                     write_blocked,

    input logic               read_done_valid,
    input logic [ORDER_W-1:0] read_done_order,
    input logic               read_local_done_valid,
    input logic [ORDER_W-1:0] read_local_done_order,
    input logic               write_done_valid,
    input logic [ORDER_W-1:0] write_done_order,

    // the tables' state, which makes the properties inductive
    input logic [ ORDER_ENTRIES-1:0]                     table_read_live,
    input logic [ ORDER_ENTRIES-1:0]                     table_write_live,
    input logic [ ORDER_ENTRIES-1:0]                     table_read_known,
    input logic [ ORDER_ENTRIES-1:0]                     table_write_known,
    input logic [ ORDER_ENTRIES-1:0][    PAGE_TAG_W-1:0] table_read_page,
    input logic [ ORDER_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] table_read_first,
    input logic [ ORDER_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] table_read_last,
    input logic [ ORDER_ENTRIES-1:0][    PAGE_TAG_W-1:0] table_write_page,
    input logic [ ORDER_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] table_write_first,
    input logic [ ORDER_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] table_write_last,
    input logic                                          read_fresh_valid,
    input logic [       ORDER_W-1:0]                     read_fresh_index,
    input logic [    PAGE_TAG_W-1:0]                     read_fresh_page,
    input logic [LINE_IN_PAGE_W-1:0]                     read_fresh_first,
    input logic [LINE_IN_PAGE_W-1:0]                     read_fresh_last,
    input logic                                          write_fresh_valid,
    input logic [       ORDER_W-1:0]                     write_fresh_index,
    input logic [    PAGE_TAG_W-1:0]                     write_fresh_page,
    input logic [LINE_IN_PAGE_W-1:0]                     write_fresh_first,
    input logic [LINE_IN_PAGE_W-1:0]                     write_fresh_last,
    input logic [ ORDER_ENTRIES-1:0][ ORDER_ENTRIES-1:0] older_writes,
    input logic [ ORDER_ENTRIES-1:0][ ORDER_ENTRIES-1:0] older_reads,
    input logic [ ORDER_ENTRIES-1:0][ ORDER_ENTRIES-1:0] burst_blockers
);

  localparam int unsigned N = ORDER_ENTRIES;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
  } burst_t;

  // lines a burst touches, none for a malformed one
  typedef struct packed {
    logic                      touches;
    logic [PAGE_W-1:0]         page;
    logic [LINE_IN_PAGE_W-1:0] first;
    logic [LINE_IN_PAGE_W-1:0] last;
  } lines_t;

  lines_t [N-1:0]        read_of;
  lines_t [N-1:0]        write_of;
  lines_t                read_lines;
  lines_t                write_lines;
  logic   [N-1:0]        read_live;
  logic   [N-1:0]        write_live;
  // write bursts accepted before each read burst, and read bursts before each write burst
  logic   [N-1:0][N-1:0] writes_before;
  logic   [N-1:0][N-1:0] reads_before;

  logic   [N-1:0]        read_new;
  logic   [N-1:0]        write_new;
  logic   [N-1:0]        read_done;
  logic   [N-1:0]        write_done;
  logic   [N-1:0]        write_has_query_line;
  logic   [N-1:0]        read_meets_query_write;
  logic   [N-1:0][N-1:0] write_meets_read;
  logic   [N-1:0]        read_conflicts;

  // a burst's lines: none for a malformed one, else its first and last line in the page
  function automatic logic well_formed(burst_t b);
    logic [          15:0] last_byte;
    logic [PAGE_OFF_W-1:0] beat_mask;
    logic [PAGE_OFF_W-1:0] start;
    logic                  aligned;
    beat_mask = (PAGE_OFF_W'(1) << b.size) - PAGE_OFF_W'(1);
    start = b.addr[PAGE_OFF_W-1:0] & ~beat_mask;
    last_byte = 16'(start) + ((16'(b.len) + 16'd1) << b.size) - 16'd1;
    aligned = (b.addr[4:0] & ((5'd1 << b.size) - 5'd1)) == '0;
    unique case (b.burst)
      AXI_BURST_INCR: return b.size <= 3'd5 && last_byte < 16'd4096;
      AXI_BURST_WRAP: return b.size <= 3'd5 && aligned && b.len inside {8'd1, 8'd3, 8'd7, 8'd15};
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [LINE_IN_PAGE_W-1:0] first_line(burst_t b);
    logic [PAGE_OFF_W-1:0] bytes;
    bytes = PAGE_OFF_W'((12'(b.len) + 12'd1) << b.size);
    if (b.burst == AXI_BURST_WRAP)
      return LINE_IN_PAGE_W'((b.addr[PAGE_OFF_W-1:0] & ~(bytes - 1'b1)) >> LINE_OFF_W);
    return b.addr[PAGE_OFF_W-1:LINE_OFF_W];
  endfunction

  function automatic logic [LINE_IN_PAGE_W-1:0] last_line(burst_t b);
    logic [PAGE_OFF_W-1:0] bytes;
    logic [PAGE_OFF_W-1:0] start;
    bytes = PAGE_OFF_W'((12'(b.len) + 12'd1) << b.size);
    if (b.burst == AXI_BURST_WRAP) start = b.addr[PAGE_OFF_W-1:0] & ~(bytes - 1'b1);
    else start = b.addr[PAGE_OFF_W-1:0] & ~((PAGE_OFF_W'(1) << b.size) - 1'b1);
    return LINE_IN_PAGE_W'((start + bytes - 1'b1) >> LINE_OFF_W);
  endfunction

  function automatic lines_t lines_of(burst_t b);
    return '{well_formed(b), b.addr[ADDR_W-1:PAGE_OFF_W], first_line(b), last_line(b)};
  endfunction

  function automatic logic has_line(lines_t b, logic [LINE_ADDR_W-1:0] line);
    return b.touches && b.page == line[LINE_ADDR_W-1:LINE_IN_PAGE_W] && line[LINE_IN_PAGE_W-1:0] >= b.first
        && line[LINE_IN_PAGE_W-1:0] <= b.last;
  endfunction

  function automatic logic share_line(lines_t a, lines_t b);
    return a.touches && b.touches && a.page == b.page && a.first <= b.last && b.first <= a.last;
  endfunction

  assign read_new = (read_take ? N'(1) : '0) << read_index;
  assign write_new = (write_take ? N'(1) : '0) << write_index;
  assign read_done = ((read_done_valid ? N'(1) : '0) << read_done_order)
                   | ((read_local_done_valid ? N'(1) : '0) << read_local_done_order);
  assign write_done = (write_done_valid ? N'(1) : '0) << write_done_order;

  // bursts between their address handshake and their last line in the queues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_live     <= '0;
      write_live    <= '0;
      writes_before <= '0;
      reads_before  <= '0;
    end else begin
      read_live  <= (read_live & ~read_done) | read_new;
      write_live <= (write_live & ~write_done) | write_new;
      for (int i = 0; i < N; i++) begin
        // an aw taken with an ar counts as the earlier of the two
        if (read_new[i]) writes_before[i] <= (write_live & ~write_done) | write_new;
        else writes_before[i] <= writes_before[i] & ~write_done;
        if (write_new[i]) reads_before[i] <= read_live & ~read_done;
        else reads_before[i] <= reads_before[i] & ~read_done;
      end
    end
  end

  assign read_lines  = lines_of('{read_addr, read_len, read_size, read_burst});
  assign write_lines = lines_of('{write_addr, write_len, write_size, write_burst});

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (read_new[i]) read_of[i] <= read_lines;
      if (write_new[i]) write_of[i] <= write_lines;
    end
  end

  always_comb begin
    for (int j = 0; j < N; j++) begin
      write_has_query_line[j]   = has_line(write_of[j], read_query_line);
      read_meets_query_write[j] = share_line(read_of[j], write_of[write_query_order]);
      for (int i = 0; i < N; i++) write_meets_read[i][j] = share_line(write_of[j], read_of[i]);
    end
    for (int i = 0; i < N; i++) read_conflicts[i] = (writes_before[i] & write_meets_read[i]) != '0;
  end

  // a read line is held by every earlier write burst still to queue a line of it
  read_line_after_earlier_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      !read_live[read_query_order]
      || (writes_before[read_query_order] & write_has_query_line & ~read_blockers) == '0);

  // a write burst is held by every earlier read burst still to queue a line it shares
  write_after_earlier_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_live[write_query_order] || write_blocked
      || (reads_before[write_query_order] & read_meets_query_write) == '0);

  // a read burst is clear only when no earlier write burst still to queue shares a line
  read_clear_after_earlier_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_live & read_clear & read_conflicts) == '0);

  // the tables hold the bursts and their order as the model does, and each known entry's
  // range holds every line of its burst
  function automatic logic covers(lines_t b, logic [PAGE_TAG_W-1:0] page,
                                  logic [LINE_IN_PAGE_W-1:0] first,
                                  logic [LINE_IN_PAGE_W-1:0] last);
    return !b.touches || (page == b.page[PAGE_TAG_W-1:0] && first <= b.first && last >= b.last);
  endfunction

  logic [N-1:0] read_covered;
  logic [N-1:0] write_covered;
  logic [N-1:0] read_unknown_blocked;
  logic [N-1:0] read_blockers_kept;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      read_covered[i] = !(read_live[i] && table_read_known[i]) ||
          covers(read_of[i], table_read_page[i], table_read_first[i], table_read_last[i]);
      write_covered[i] = !(write_live[i] && table_write_known[i]) ||
          covers(write_of[i], table_write_page[i], table_write_first[i], table_write_last[i]);
      read_unknown_blocked[i] = !read_live[i] || table_read_known[i] || burst_blockers[i] == '1;
      read_blockers_kept[i] = !read_live[i]
                           || (writes_before[i] & write_meets_read[i] & ~burst_blockers[i]) == '0;
    end
  end

  table_live_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_read_live == read_live && table_write_live == write_live);

  table_order_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      older_writes == writes_before && older_reads == reads_before);

  order_of_live_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) only_live(
      writes_before, write_live
  ) && only_live(
      reads_before, read_live
  ));

  function automatic logic only_live(logic [N-1:0][N-1:0] rows, logic [N-1:0] live);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < N; i++) ok &= (rows[i] & ~live) == '0;
    return ok;
  endfunction

  table_range_covers :
  assert property (@(posedge clk) disable iff (!rst_n) read_covered == '1 && write_covered == '1);

  table_unknown_only_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((read_live & ~table_read_known) & ~((read_fresh_valid ? N'(1) : '0) << read_fresh_index))
      == '0 && ((write_live & ~table_write_known)
                & ~((write_fresh_valid ? N'(1) : '0) << write_fresh_index)) == '0);

  table_fresh_of_live_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!read_fresh_valid || read_live[read_fresh_index])
      && (!write_fresh_valid || write_live[write_fresh_index]));

  table_fresh_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(read_fresh_valid && read_live[read_fresh_index])
       || covers(
      read_of[read_fresh_index], read_fresh_page, read_fresh_first, read_fresh_last
  )) && (!(write_fresh_valid && write_live[write_fresh_index]) || covers(
      write_of[write_fresh_index], write_fresh_page, write_fresh_first, write_fresh_last
  )));

  table_unknown_read_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_unknown_blocked == '1 && read_blockers_kept == '1);

  // handshake and completion contract of the port
  if (ASSUME_INPUTS) begin : g_assume
    read_take_with_room :
    assume property (@(posedge clk) disable iff (!rst_n) !read_take || read_room);

    write_take_with_room :
    assume property (@(posedge clk) disable iff (!rst_n) !write_take || write_room);

    read_done_of_live_burst :
    assume property (@(posedge clk) disable iff (!rst_n)
        (read_done & ~read_live) == '0
        && !(read_done_valid && read_local_done_valid
             && read_done_order == read_local_done_order));

    write_done_of_live_burst :
    assume property (@(posedge clk) disable iff (!rst_n) (write_done & ~write_live) == '0);
  end else begin : g_assert
    read_take_with_room :
    assert property (@(posedge clk) disable iff (!rst_n) !read_take || read_room);

    write_take_with_room :
    assert property (@(posedge clk) disable iff (!rst_n) !write_take || write_room);

    read_done_of_live_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        (read_done & ~read_live) == '0
        && !(read_done_valid && read_local_done_valid
             && read_done_order == read_local_done_order));

    write_done_of_live_burst :
    assert property (@(posedge clk) disable iff (!rst_n) (write_done & ~write_live) == '0);
  end

endmodule
