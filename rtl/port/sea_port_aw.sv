module sea_port_aw
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter int unsigned BURST_W   = 4,
    parameter int unsigned AMO_SLOTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic [  AWUSER_W-1:0] s_axi_awuser,

    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,

    // handshake order
    input logic                     order_room,
    input logic [      ORDER_W-1:0] order_index,
    input logic [ORDER_ENTRIES-1:0] order_in_window,

    // write reorder slot
    input  logic                alloc_ready,
    input  logic [ BURST_W-1:0] alloc_burst,
    output logic                alloc_valid,
    output logic [AXI_ID_W-1:0] alloc_id,

    // atomic r beat sent, its room is free again
    input logic amo_sent,

    // expected wlast, for the checker
    output logic beat_taken,
    output logic beat_last,
    output logic beat_wlast,

    // assembled line towards the bank queues, held in the build register until taken
    output logic                         line_valid,
    input  logic                         line_ready,
    output write_line_t                  line_out,
    output logic        [LINE_BYTES-1:0] line_mask,
    output logic        [    LINE_W-1:0] line_data,

    // a well-formed walker hint, offered before its line completes
    output logic                   hint_valid,
    input  logic                   hint_ready,
    output logic [ AXI_DATA_W-1:0] hint_descriptor,
    output logic [STREAM_ID_W-1:0] hint_stream
);

  localparam int unsigned AMO_COUNT_W = $clog2(AMO_SLOTS + 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [AWUSER_W-1:0]   user;
    logic [ORDER_W-1:0]    order;
    logic [BURST_W-1:0]    slot;
  } address_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } beat_t;

  typedef struct packed {
    logic [TXN_W-1:0]       burst;
    logic [AXI_ID_W-1:0]    id;
    logic [STREAM_ID_W-1:0] stream;
    logic [ORDER_W-1:0]     order;
    logic                   atomic;
    amo_op_e                amo_op;
    logic                   amo_wide;
    logic                   drop;
    axi_resp_e              drop_resp;
    logic                   need_read_beat;
    logic                   hint;
  } info_t;

  address_t                       in_address;
  address_t                       address;
  logic                           address_valid;
  logic                           address_fifo_ready;
  logic        [   AMO_OPC_W-1:0] opcode;
  logic                           wrap_len_ok;
  logic                           aligned;
  logic                           bad_burst;
  logic                           hint_ok;
  logic                           in_window;
  logic                           is_atomic;
  logic                           well_formed;
  amo_op_e                        amo_op;
  logic                           amo_wide;
  logic                           drop;
  logic        [             2:0] size;
  logic                           decode;
  logic                           split_in_ready;
  info_t                          address_info;

  logic        [ AMO_COUNT_W-1:0] amo_count;
  logic                           amo_room;

  logic                           split_valid;
  logic                           split_ready;
  // verilator lint_off UNUSEDSIGNAL
  // a write's last line is always the last one sent to a bank
  split_line_t                    split_line;
  // verilator lint_on UNUSEDSIGNAL
  info_t                          split_info;

  beat_t                          in_beat;
  beat_t                          beat;
  logic                           beat_valid;
  logic                           arrive;
  logic                           skid_valid;
  beat_t                          skid;
  logic                           step;
  logic                           record_end;
  logic        [BEAT_COUNT_W-1:0] beat_count;
  logic        [  LINE_OFF_W-1:0] saved_offset;
  logic        [  LINE_OFF_W-1:0] offset;
  logic        [  AXI_STRB_W-1:0] strobe;
  logic        [  LINE_BYTES-1:0] line_strobe;
  logic        [      LINE_W-1:0] line_beat;
  logic        [  LINE_BYTES-1:0] build_mask;
  logic        [      LINE_W-1:0] build_data;
  logic        [  LINE_BYTES-1:0] next_mask;
  logic        [  LINE_BYTES-1:0] held_mask;
  logic        [      LINE_W-1:0] held_data;
  logic                           reuse_start;
  logic        [  LINE_BYTES-1:0] base_mask;
  logic        [  LINE_BYTES-1:0] data_lanes;
  logic                           strobes_ok;
  logic                           complete;
  logic                           room;
  write_line_t                    emit;
  write_line_t                    finished;
  logic                           finished_hint;
  logic                           hint_sent;
  logic                           line_leave;
  logic                           hint_held;

  // verilator lint_off UNUSEDSIGNAL
  // fifo occupancy not needed
  logic        [             1:0] address_count;
  // verilator lint_on UNUSEDSIGNAL

  // acceptance
  assign in_address.id = s_axi_awid;
  assign in_address.addr = s_axi_awaddr;
  assign in_address.len = s_axi_awlen;
  assign in_address.size = s_axi_awsize;
  assign in_address.burst = s_axi_awburst;
  assign in_address.user = s_axi_awuser;
  assign in_address.order = order_index;
  assign in_address.slot = alloc_burst;
  assign s_axi_awready = enable && order_room && alloc_ready && address_fifo_ready;

  sea_fifo #(
      .T    (address_t),
      .DEPTH(2)
  ) u_address_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (s_axi_awvalid && enable && order_room && alloc_ready),
      .in_ready (address_fifo_ready),
      .in_data  (in_address),
      .out_valid(address_valid),
      .out_ready(decode),
      .out_data (address),
      .count    (address_count)
  );

  assign in_beat.data = s_axi_wdata;
  assign in_beat.strb = s_axi_wstrb;
  assign in_beat.last = s_axi_wlast;

  // a w beat goes straight into the build register, or waits in the skid register while the
  // build register cannot take it; wready is the skid register's state
  assign s_axi_wready = enable && !skid_valid;
  assign arrive = s_axi_wvalid && s_axi_wready;
  assign beat_valid = skid_valid || arrive;
  assign beat = skid_valid ? skid : in_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else if (arrive && !step) begin
      skid_valid <= 1'b1;
    end else if (step) begin
      skid_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive && !step) begin
      skid <= in_beat;
    end
  end

  // opcode and burst checks
  assign opcode = address.user[AWUSER_W-1:STREAM_ID_W];
  assign wrap_len_ok = (address.len == 8'd1) || (address.len == 8'd3)
                    || (address.len == 8'd7) || (address.len == 8'd15);
  assign aligned = (address.addr[4:0] & 5'((6'd1 << address.size) - 6'd1)) == '0;
  assign bad_burst = (address.burst == AXI_BURST_FIXED) || (address.burst == 2'b11)
                  || (address.size > 3'd5)
                  || ((address.burst == AXI_BURST_WRAP) && !(wrap_len_ok && aligned))
                  || ((address.burst == AXI_BURST_INCR)
                      && crosses_page(
      address.addr[PAGE_OFF_W-1:0], address.len, address.size
  ));
  assign hint_ok = (address.len == 8'd0) && (address.size == 3'd5)
                && (address.burst == AXI_BURST_INCR);
  assign size = (address.size > 3'd5) ? 3'd5 : address.size;

  sea_port_amo u_amo (
      .addr       (address.addr[2:0]),
      .len        (address.len),
      .size       (address.size),
      .burst      (address.burst),
      .opcode     (opcode),
      .is_atomic  (is_atomic),
      .well_formed(well_formed),
      .amo_op     (amo_op),
      .amo_wide   (amo_wide),
      .beat_offset(offset[4:0]),
      .beat_wide  (split_info.amo_wide),
      .wstrb      (beat.strb),
      .strobes_ok (strobes_ok)
  );

  // hints are dropped while no walker takes them
  assign drop = (opcode == WOP_HINT) || (opcode > WOP_HINT) || (is_atomic && !well_formed)
             || (opcode == WOP_WRITE && bad_burst);

  assign address_info.burst = TXN_W'(address.slot);
  assign address_info.id = address.id;
  assign address_info.stream = address.user[STREAM_ID_W-1:0];
  assign address_info.order = address.order;
  assign address_info.atomic = is_atomic && well_formed;
  assign address_info.amo_op = amo_op;
  assign address_info.amo_wide = amo_wide;
  assign address_info.drop = drop;
  assign address_info.drop_resp = (opcode == WOP_HINT && hint_ok) ? RESP_OKAY : RESP_SLVERR;
  assign address_info.need_read_beat = is_atomic;
  assign address_info.hint = opcode == WOP_HINT && hint_ok;

  // the burst's write reorder slot is taken with the address handshake, in acceptance order
  assign decode = address_valid && split_in_ready && (amo_room || !is_atomic);
  assign alloc_valid = s_axi_awvalid && s_axi_awready;
  assign alloc_id = s_axi_awid;

  // atomic r beats in flight
  assign amo_room = (amo_count != AMO_COUNT_W'(AMO_SLOTS));
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      amo_count <= '0;
    end else if ((decode && is_atomic) && !amo_sent) begin
      amo_count <= amo_count + 1'b1;
    end else if (amo_sent && !(decode && is_atomic)) begin
      amo_count <= amo_count - 1'b1;
    end
  end

  sea_port_split #(
      .INFO(info_t)
  ) u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (decode),
      .in_ready (split_in_ready),
      .in_addr  (address.addr),
      .in_len   (address.len),
      .in_size  (size),
      .in_wrap  ((address.burst == AXI_BURST_WRAP) && !bad_burst && !drop),
      .in_info  (address_info),
      .out_valid(split_valid),
      .out_ready(split_ready),
      .out_line (split_line),
      .out_info (split_info)
  );

  // beat into the line being built; an atomic keeps its whole half so the compare value
  // travels with the operand, and a hint keeps its whole descriptor
  assign offset = (beat_count == '0) ? split_line.offset : saved_offset;
  assign strobe = beat.strb & beat_lanes(split_line.size, offset[4:0]);
  assign line_strobe = offset[LINE_OFF_W-1] ? {strobe, AXI_STRB_W'(0)} : {AXI_STRB_W'(0), strobe};
  assign line_beat = {beat.data, beat.data};
  assign data_lanes = !(split_info.atomic || split_info.hint) ? line_strobe
                    : offset[LINE_OFF_W-1] ? {{AXI_STRB_W{1'b1}}, AXI_STRB_W'(0)}
                    : {AXI_STRB_W'(0), {AXI_STRB_W{1'b1}}};
  assign reuse_start = (beat_count == '0) && split_line.reuse;
  assign base_mask = reuse_start ? held_mask : (beat_count == '0) ? '0 : build_mask;
  assign next_mask = base_mask | line_strobe;

  // the build register takes a beat while it is not holding a finished line, or while that
  // line leaves
  assign line_leave = line_valid && line_ready;
  assign room = !complete || line_leave;
  assign record_end = (beat_count + 1'b1) == split_line.beats;
  assign step = split_valid && beat_valid && room;
  assign split_ready = step && record_end;
  assign beat_taken = step;
  assign beat_last = record_end && split_line.last;
  assign beat_wlast = beat.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
      complete   <= 1'b0;
    end else begin
      if (step) begin
        beat_count <= record_end ? '0 : beat_count + 1'b1;
      end
      if (step && record_end && !split_line.whole) begin
        complete <= 1'b1;
      end else if (line_leave) begin
        complete <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      build_mask   <= next_mask;
      saved_offset <= next_offset(offset, split_line.size, split_line.wrap_mask);
    end
    if (step && record_end) begin
      finished <= emit;
    end
  end

  // data bytes are written one enable per byte lane, untouched lanes hold
  always_ff @(posedge clk) begin
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (step && data_lanes[i]) begin
        build_data[i*8+:8] <= line_beat[i*8+:8];
      end else if (step && reuse_start) begin
        build_data[i*8+:8] <= held_data[i*8+:8];
      end
    end
  end

  // a wrap burst that comes back to its first line keeps that line's first bytes here while the
  // lines between are built, and sends the line once, whole, at its last beat
  always_ff @(posedge clk) begin
    if (step && record_end && split_line.whole) begin
      held_mask <= next_mask;
      for (int i = 0; i < LINE_BYTES; i++) begin
        held_data[i*8+:8] <= data_lanes[i] ? line_beat[i*8+:8] : build_data[i*8+:8];
      end
    end
  end

  // a hint line completes once the walker unit has taken the hint
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_hint <= 1'b0;
      hint_sent     <= 1'b0;
    end else begin
      if (step && record_end) finished_hint <= split_info.hint;
      if (line_leave) hint_sent <= 1'b0;
      else if (hint_valid && hint_ready) hint_sent <= 1'b1;
    end
  end

  // finished line
  assign in_window = order_in_window[split_info.order];

  always_comb begin
    emit.line = split_line.line;
    emit.amo_op = split_info.amo_op;
    emit.amo_wide = split_info.amo_wide;
    emit.amo_offset = offset;
    emit.burst = split_info.burst;
    emit.last = split_line.last;
    emit.id = split_info.id;
    emit.stream = split_info.stream;
    emit.order = split_info.order;
    emit.need_read_beat = split_info.need_read_beat && split_line.last;
    emit.kind = WLINE_LOCAL;
    emit.resp = RESP_OKAY;
    if (split_info.drop) begin
      emit.resp = split_info.drop_resp;
    end else if (split_info.atomic && !strobes_ok) begin
      emit.resp = RESP_SLVERR;
    end else if (!in_window) begin
      emit.resp = RESP_DECERR;
    end else if (split_info.atomic) begin
      emit.kind = WLINE_AMO;
    end else if (next_mask != '0) begin
      emit.kind = WLINE_STORE;
    end
  end

  assign line_valid = complete && !hint_held;
  assign line_out = finished;
  assign line_mask = build_mask;
  assign line_data = build_data;

  // hint towards the walker unit
  assign hint_held = finished_hint && !hint_sent;
  assign hint_valid = complete && hint_held;
  assign hint_stream = finished.stream;
  assign hint_descriptor = finished.amo_offset[LINE_OFF_W-1] ? build_data[LINE_W-1:AXI_DATA_W]
                                                             : build_data[AXI_DATA_W-1:0];

endmodule
