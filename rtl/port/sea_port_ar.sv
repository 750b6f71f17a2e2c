module sea_port_ar
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter int unsigned SLOT_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic [  ARUSER_W-1:0] s_axi_aruser,

    // handshake order
    input  logic                     order_room,
    input  logic [      ORDER_W-1:0] order_index,
    input  logic [ORDER_ENTRIES-1:0] order_in_window,
    output logic                     local_done_valid,
    output logic [      ORDER_W-1:0] local_done_order,

    // last line of a burst sent to a bank has reached the queues, and the entries whose burst
    // still has its return to the first line ahead
    input  logic                     queued_valid,
    input  logic [      ORDER_W-1:0] queued_order,
    output logic [ORDER_ENTRIES-1:0] return_open,

    // read reorder slot
    input  logic                         alloc_ready,
    input  logic      [      SLOT_W-1:0] alloc_slot,
    output logic                         alloc_valid,
    output logic      [    AXI_ID_W-1:0] alloc_id,
    output logic      [  LINE_OFF_W-1:0] alloc_offset,
    output logic      [             2:0] alloc_size,
    output logic      [BEAT_COUNT_W-1:0] alloc_beats,
    output logic      [  LINE_OFF_W-1:0] alloc_wrap,
    output logic                         alloc_last,
    output logic                         alloc_first,
    output logic      [     ORDER_W-1:0] alloc_order,
    output logic                         alloc_local,
    output logic                         alloc_keep,
    output logic                         alloc_reuse,
    output logic      [      SLOT_W-1:0] alloc_first_slot,
    output axi_resp_e                    alloc_resp,

    // last line of a local burst handled, named by the burst's first slot
    output logic             local_issued_valid,
    output logic [TXN_W-1:0] local_issued_first,

    // line requests towards the bank queues
    output logic       line_valid,
    input  logic       line_ready,
    output read_line_t line_out
);

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [ARUSER_W-1:0]   user;
    logic [ORDER_W-1:0]    order;
  } address_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [STREAM_ID_W-1:0] stream;
    logic [ORDER_W-1:0]     order;
    logic                   bad;
  } info_t;

  address_t                        in_address;
  address_t                        address;
  logic                            address_valid;
  logic                            address_ready;
  logic                            fifo_ready;
  logic                            bad;
  logic                            wrap_len_ok;
  logic                            aligned;
  logic        [              2:0] size;

  logic                            split_valid;
  logic                            split_ready;
  split_line_t                     split_line;
  info_t                           split_info;
  info_t                           address_info;

  logic                            fire;
  logic                            in_window;
  logic                            is_local;
  logic                            reuse;
  logic                            return_done;
  logic                            queued_now;
  logic        [ORDER_ENTRIES-1:0] return_queued;
  logic                            line_fifo_ready;
  read_line_t                      line_in;
  logic                            started;
  logic        [        TXN_W-1:0] first_slot;
  logic        [        TXN_W-1:0] first;

  // verilator lint_off UNUSEDSIGNAL
  // fifo occupancy not needed
  logic        [              1:0] address_count;
  // verilator lint_on UNUSEDSIGNAL

  // acceptance
  assign in_address.id = s_axi_arid;
  assign in_address.addr = s_axi_araddr;
  assign in_address.len = s_axi_arlen;
  assign in_address.size = s_axi_arsize;
  assign in_address.burst = s_axi_arburst;
  assign in_address.user = s_axi_aruser;
  assign in_address.order = order_index;
  assign s_axi_arready = enable && order_room && fifo_ready;

  sea_fifo #(
      .T    (address_t),
      .DEPTH(2)
  ) u_address_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (s_axi_arvalid && enable && order_room),
      .in_ready (fifo_ready),
      .in_data  (in_address),
      .out_valid(address_valid),
      .out_ready(address_ready),
      .out_data (address),
      .count    (address_count)
  );

  // burst checks
  assign wrap_len_ok = (address.len == 8'd1) || (address.len == 8'd3)
                    || (address.len == 8'd7) || (address.len == 8'd15);
  assign aligned = (address.addr[4:0] & 5'((6'd1 << address.size) - 6'd1)) == '0;
  assign bad = (address.burst == AXI_BURST_FIXED) || (address.burst == 2'b11)
            || (address.size > 3'd5)
            || ((address.burst == AXI_BURST_WRAP) && !(wrap_len_ok && aligned))
            || ((address.burst == AXI_BURST_INCR)
                && crosses_page(
      address.addr[PAGE_OFF_W-1:0], address.len, address.size
  ));
  assign size = (address.size > 3'd5) ? 3'd5 : address.size;

  assign address_info.id = address.id;
  assign address_info.stream = address.user[STREAM_ID_W-1:0];
  assign address_info.order = address.order;
  assign address_info.bad = bad;

  sea_port_split #(
      .INFO(info_t)
  ) u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (address_valid),
      .in_ready (address_ready),
      .in_addr  (address.addr),
      .in_len   (address.len),
      .in_size  (size),
      .in_wrap  ((address.burst == AXI_BURST_WRAP) && !bad),
      .in_info  (address_info),
      .out_valid(split_valid),
      .out_ready(split_ready),
      .out_line (split_line),
      .out_info (split_info)
  );

  // slot allocation, lines outside the windows or of a bad burst stay local
  assign in_window = order_in_window[split_info.order];
  assign is_local = split_info.bad || !in_window;
  assign reuse = split_line.reuse && !is_local;
  assign fire = split_valid && alloc_ready && (is_local || reuse || line_fifo_ready);
  assign split_ready = fire;

  assign alloc_valid = fire;
  assign alloc_id = split_info.id;
  assign alloc_offset = split_line.offset;
  assign alloc_size = split_line.size;
  assign alloc_beats = split_line.beats;
  assign alloc_wrap = split_line.wrap_mask;
  assign alloc_last = split_line.last;
  assign alloc_local = is_local;

  // a wrap burst back in its first line reads the beats its first slot holds
  assign alloc_keep = split_line.whole && !is_local;
  assign alloc_reuse = reuse;
  assign alloc_first_slot = SLOT_W'(first);
  assign alloc_resp = split_info.bad ? RESP_SLVERR : in_window ? RESP_OKAY : RESP_DECERR;
  assign local_issued_valid = fire && is_local && split_line.last;
  assign local_issued_first = first;

  // the order entry of a wrap burst that comes back to its first line stays taken until both
  // its last bank line has reached the queues and its return has a slot, so the return reads
  // its own burst's window verdict, and only the later of the two ends the entry
  assign queued_now = queued_valid && queued_order == split_info.order;
  assign return_done = fire && reuse && (return_queued[split_info.order] || queued_now);
  assign local_done_valid = local_issued_valid || return_done;
  assign local_done_order = split_info.order;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_open   <= '0;
      return_queued <= '0;
    end else begin
      for (int i = 0; i < ORDER_ENTRIES; i++) begin
        if (fire && split_line.whole && !is_local && split_info.order == ORDER_W'(i)) begin
          return_open[i] <= 1'b1;
        end else if (fire && reuse && split_info.order == ORDER_W'(i)) begin
          return_open[i] <= 1'b0;
        end
        if (fire && reuse && split_info.order == ORDER_W'(i)) begin
          return_queued[i] <= 1'b0;
        end else if (queued_valid && queued_order == ORDER_W'(i) && return_open[i]) begin
          return_queued[i] <= 1'b1;
        end
      end
    end
  end

  // slot of the first line of the burst in flight
  assign alloc_first = !started;
  assign alloc_order = split_info.order;
  assign first = started ? first_slot : TXN_W'(alloc_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (fire) begin
      started <= !split_line.last;
    end
  end

  always_ff @(posedge clk) begin
    if (fire && !started) begin
      first_slot <= TXN_W'(alloc_slot);
    end
  end

  assign line_in.line = split_line.line;
  assign line_in.slot = TXN_W'(alloc_slot);
  assign line_in.first = first;
  assign line_in.halves = split_line.whole ? '1 : line_halves(
      split_line.offset, split_line.size, split_line.beats, split_line.wrap_mask
  );
  assign line_in.stream = split_info.stream;
  assign line_in.order = split_info.order;
  assign line_in.last = split_line.bank_last;

  // the head feeds the bank queue decisions directly
  sea_port_pipe #(
      .T(read_line_t)
  ) u_line_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire && !is_local && !reuse),
      .in_ready (line_fifo_ready),
      .in_data  (line_in),
      .out_valid(line_valid),
      .out_ready(line_ready),
      .out_data (line_out)
  );

endmodule
