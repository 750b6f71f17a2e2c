module sea_port_order_table
  import sea_pkg::*;
  import sea_port_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // windows, checked in the handshake cycle
    input window_t host_window,
    input window_t dev_window,

    // address handshake
    input  logic               take,
    input  logic [ ADDR_W-1:0] addr,
    input  logic [        7:0] len,
    input  logic [        2:0] size,
    input  logic [        1:0] burst,
    output logic               room,
    output logic [ORDER_W-1:0] index,

    // bursts whose last line has been handled
    input  logic [ORDER_ENTRIES-1:0] done,
    output logic [ORDER_ENTRIES-1:0] live,
    output logic [ORDER_ENTRIES-1:0] known,
    output logic [ORDER_ENTRIES-1:0] in_window,

    // lines each entry may touch
    output logic [ORDER_ENTRIES-1:0][    PAGE_TAG_W-1:0] entry_page,
    output logic [ORDER_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] entry_first,
    output logic [ORDER_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] entry_last,

    // the entry being captured this cycle
    output logic                      fresh_valid,
    output logic [       ORDER_W-1:0] fresh_index,
    output logic [    PAGE_TAG_W-1:0] fresh_page,
    output logic [LINE_IN_PAGE_W-1:0] fresh_first,
    output logic [LINE_IN_PAGE_W-1:0] fresh_last
);

  localparam int unsigned REGION_W = 10;

  // handshake captured, range and window worked out a cycle later
  logic                      capture_valid;
  logic [       ORDER_W-1:0] capture_index;
  logic [    PAGE_TAG_W-1:0] capture_page;
  logic                      capture_in_window;
  logic [    PAGE_OFF_W-1:0] capture_offset;
  logic [               7:0] capture_len;
  logic [               2:0] capture_size;
  logic                      capture_wrap;

  logic [               2:0] clamped_size;
  logic [    PAGE_OFF_W-1:0] aligned;
  // verilator lint_off UNUSEDSIGNAL
  // byte offsets inside the line are not needed
  logic [              15:0] incr_end;
  logic [      REGION_W-1:0] region;
  logic [    PAGE_OFF_W-1:0] region_mask;
  logic [    PAGE_OFF_W-1:0] wrap_base;
  logic [    PAGE_OFF_W-1:0] wrap_end;
  // verilator lint_on UNUSEDSIGNAL
  logic [LINE_IN_PAGE_W-1:0] first;
  logic [LINE_IN_PAGE_W-1:0] last;
  logic                      window_hit;

  // lowest free entry
  always_comb begin
    room  = 1'b0;
    index = '0;
    for (int i = ORDER_ENTRIES - 1; i >= 0; i--) begin
      if (!live[i]) begin
        room  = 1'b1;
        index = ORDER_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live          <= '0;
      known         <= '0;
      capture_valid <= 1'b0;
    end else begin
      live <= (live & ~done) | ((take ? ORDER_ENTRIES'(1) : '0) << index);
      known <= (known & ~done & ~((take ? ORDER_ENTRIES'(1) : '0) << index))
             | ((capture_valid ? ORDER_ENTRIES'(1) : '0) << capture_index);
      capture_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      capture_index <= index;
      capture_page <= addr[PAGE_OFF_W+:PAGE_TAG_W];
      capture_in_window <= page_in_window(
          addr[ADDR_W-1:PAGE_OFF_W], host_window
      ) || page_in_window(
          addr[ADDR_W-1:PAGE_OFF_W], dev_window
      );
      capture_offset <= addr[PAGE_OFF_W-1:0];
      capture_len <= len;
      capture_size <= size;
      capture_wrap <= (burst == AXI_BURST_WRAP);
    end
  end

  // lines of the page the burst can touch; a malformed burst touches none, any range will do
  assign clamped_size = (capture_size > 3'd5) ? 3'd5 : capture_size;
  assign aligned = capture_offset & ~((PAGE_OFF_W'(1) << clamped_size) - PAGE_OFF_W'(1));
  assign incr_end = 16'(aligned) + (16'(capture_len) << clamped_size);
  assign region = (REGION_W'(capture_len[3:0]) + REGION_W'(1)) << clamped_size;
  assign region_mask = PAGE_OFF_W'(region - 1'b1);
  assign wrap_base = capture_offset & ~region_mask;
  assign wrap_end = wrap_base | region_mask;

  always_comb begin
    if (capture_wrap) begin
      first = wrap_base[PAGE_OFF_W-1:LINE_OFF_W];
      last  = wrap_end[PAGE_OFF_W-1:LINE_OFF_W];
    end else begin
      first = capture_offset[PAGE_OFF_W-1:LINE_OFF_W];
      last  = (incr_end[15:PAGE_OFF_W] != '0) ? '1 : incr_end[PAGE_OFF_W-1:LINE_OFF_W];
    end
  end

  assign window_hit  = capture_in_window;

  assign fresh_valid = capture_valid;
  assign fresh_index = capture_index;
  assign fresh_page  = capture_page;
  assign fresh_first = first;
  assign fresh_last  = last;

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      entry_page[capture_index]  <= capture_page;
      entry_first[capture_index] <= first;
      entry_last[capture_index]  <= last;
      in_window[capture_index]   <= window_hit;
    end
  end

endmodule
