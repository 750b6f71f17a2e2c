module sea_port_enq
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter  int unsigned PORT_INDEX  = 0,
    parameter  int unsigned BANKS       = 4,
    parameter  int unsigned QUEUE_DEPTH = 4,
    parameter  int unsigned BUFFERS     = 8,
    parameter  int unsigned BURST_W     = 4,
    parameter  int unsigned STORE_W     = 5,
    localparam int unsigned BANK_W      = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned BUFFER_W    = (BUFFERS > 1) ? $clog2(BUFFERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // order fields are used by the handshake order tables
    input  logic       read_valid,
    output logic       read_ready,
    input  read_line_t read_line,

    input  logic        write_valid,
    output logic        write_ready,
    input  write_line_t write_line,
    // verilator lint_on UNUSEDSIGNAL

    // an earlier handshake of the other direction still holds the line
    input logic read_blocked,
    input logic write_blocked,

    // write reorder buffer
    input  logic                       store_ready,
    input  logic      [   STORE_W-1:0] store_slot,
    output logic                       line_valid,
    output logic      [   BURST_W-1:0] line_burst,
    output axi_resp_e                  line_resp,
    output logic                       line_close,
    output logic                       line_new,
    output logic                       line_merge,
    output logic      [   STORE_W-1:0] line_merge_slot,
    output logic                       line_merge_joined,
    output logic                       line_amo,
    output logic      [  AXI_ID_W-1:0] line_amo_id,
    output logic      [LINE_OFF_W-1:0] line_amo_offset,
    output logic                       line_amo_wide,

    // r beat of a refused atomic
    output logic       local_valid,
    input  logic       local_ready,
    output read_beat_t local_beat,

    // issue, one queue per bank
    output logic      [BANKS-1:0] issue_valid,
    input  logic      [BANKS-1:0] issue_ready,
    output bank_req_t [BANKS-1:0] issue_req
);

  logic        [  BANK_W-1:0]                  read_bank;
  logic        [  BANK_W-1:0]                  write_bank;
  logic                                        write_local;
  logic                                        write_hit;
  logic                                        read_open;
  logic                                        write_open;
  logic                                        conflict;
  logic                                        prefer_read;
  logic                                        read_go;
  logic                                        write_go;
  logic                                        read_fire;
  logic                                        write_fire;
  logic                                        write_new;
  logic                                        write_merge;
  req_op_e                                     write_op;

  // bank queues
  logic        [   BANKS-1:0]                  push_valid;
  logic        [   BANKS-1:0]                  push_ready;
  logic        [   BANKS-1:0]                  merge_hit;
  logic        [   BANKS-1:0][      TXN_W-1:0] merge_txn;
  logic        [   BANKS-1:0][   BUFFER_W-1:0] merge_buffer;
  logic        [   BANKS-1:0][      TXN_W-1:0] merge_burst;
  logic        [   BANKS-1:0]                  out_valid;
  logic        [   BANKS-1:0]                  pop;
  req_op_e     [   BANKS-1:0]                  out_op;
  logic        [   BANKS-1:0][LINE_ADDR_W-1:0] out_line;
  logic        [   BANKS-1:0][      TXN_W-1:0] out_txn;
  logic        [   BANKS-1:0][STREAM_ID_W-1:0] out_stream;
  logic        [   BANKS-1:0][   BUFFER_W-1:0] out_buffer;
  logic        [   BANKS-1:0]                  fifo_ready;
  bank_req_t   [   BANKS-1:0]                  fifo_in;
  // verilator lint_off UNUSEDSIGNAL
  // fifo occupancy not needed
  logic        [   BANKS-1:0][            1:0] issue_count;
  // verilator lint_on UNUSEDSIGNAL

  // store data buffer
  logic        [ BUFFERS-1:0]                  buffer_valid;
  store_data_t [ BUFFERS-1:0]                  buffer;
  logic                                        buffer_free;
  logic        [BUFFER_W-1:0]                  buffer_index;
  logic        [BUFFER_W-1:0]                  hit_buffer;

  if (BANKS > 1) begin : g_banks
    assign read_bank  = read_line.line[BANK_W-1:0];
    assign write_bank = write_line.line[BANK_W-1:0];
  end else begin : g_one_bank
    assign read_bank  = '0;
    assign write_bank = '0;
  end

  // read and write lines for one bank take turns
  assign write_local = (write_line.kind == WLINE_LOCAL);
  assign write_hit = (write_line.kind == WLINE_STORE) && merge_hit[write_bank];
  assign write_op = (write_line.kind == WLINE_AMO) ? REQ_AMO : REQ_STORE;
  assign read_open = read_valid && !read_blocked;
  assign write_open = write_valid && !write_blocked;
  assign conflict = read_open && write_open && !write_local && read_bank == write_bank;
  assign read_go = read_open && (!conflict || prefer_read);
  assign write_go = write_open && (!conflict || !prefer_read);
  assign read_fire = read_go && push_ready[read_bank];
  assign write_fire = write_go && (write_local ? (!write_line.need_read_beat || local_ready)
                                 : write_hit ? 1'b1
                                 : (push_ready[write_bank] && buffer_free && store_ready));
  assign write_new = write_fire && !write_local && !write_hit;
  assign write_merge = write_fire && write_hit;
  assign read_ready = read_fire;
  assign write_ready = write_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_read <= 1'b0;
    end else if (conflict) begin
      prefer_read <= !prefer_read;
    end
  end

  // burst bookkeeping
  assign line_valid = write_fire;
  assign line_burst = BURST_W'(write_line.burst);
  assign line_resp = write_local ? write_line.resp : RESP_OKAY;
  assign line_close = write_line.last;
  assign line_new = write_new;
  assign line_merge = write_merge;
  assign line_merge_slot = STORE_W'(merge_txn[write_bank]);
  assign line_merge_joined = (merge_burst[write_bank] == write_line.burst);
  assign line_amo = (write_line.kind == WLINE_AMO);
  assign line_amo_id = write_line.id;
  assign line_amo_offset = write_line.amo_offset;
  assign line_amo_wide = write_line.amo_wide;

  assign local_valid = write_go && write_local && write_line.need_read_beat;
  assign local_beat.id = write_line.id;
  assign local_beat.data = '0;
  assign local_beat.resp = write_line.resp;
  assign local_beat.last = 1'b1;

  for (genvar b = 0; b < BANKS; b++) begin : g_queue
    logic                      push_read;
    req_op_e                   push_op;
    logic    [LINE_ADDR_W-1:0] push_line;
    logic    [      TXN_W-1:0] push_txn;
    logic    [STREAM_ID_W-1:0] push_stream;

    // queue push, the read or the write line aimed at this bank
    assign push_read = read_fire && read_bank == BANK_W'(b);
    assign push_valid[b] = push_read || (write_new && write_bank == BANK_W'(b));
    assign push_op = push_read ? REQ_LOAD : write_op;
    assign push_line = push_read ? read_line.line : write_line.line;
    assign push_txn = push_read ? read_line.slot : TXN_W'(store_slot);
    assign push_stream = push_read ? read_line.stream : write_line.stream;

    sea_port_bankq #(
        .DEPTH   (QUEUE_DEPTH),
        .BUFFER_W(BUFFER_W)
    ) u_queue (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_valid  (push_valid[b]),
        .push_ready  (push_ready[b]),
        .push_op     (push_op),
        .push_line   (push_line),
        .push_txn    (push_txn),
        .push_stream (push_stream),
        .push_buffer (buffer_index),
        .push_burst  (write_line.burst),
        .query_line  (write_line.line),
        .merge_hit   (merge_hit[b]),
        .merge_txn   (merge_txn[b]),
        .merge_buffer(merge_buffer[b]),
        .merge_burst (merge_burst[b]),
        .merge       (write_merge && write_bank == BANK_W'(b)),
        .out_valid   (out_valid[b]),
        .pop         (pop[b]),
        .out_op      (out_op[b]),
        .out_line    (out_line[b]),
        .out_txn     (out_txn[b]),
        .out_stream  (out_stream[b]),
        .out_buffer  (out_buffer[b])
    );

    assign pop[b] = out_valid[b] && fifo_ready[b];

    always_comb begin
      fifo_in[b] = '0;
      fifo_in[b].op = out_op[b];
      fifo_in[b].line = out_line[b];
      fifo_in[b].stream = out_stream[b];
      fifo_in[b].port = PORT_IDX_W'(PORT_INDEX);
      fifo_in[b].txn = out_txn[b];
      if (out_op[b] != REQ_LOAD) begin
        fifo_in[b].mask = buffer[out_buffer[b]].mask;
        fifo_in[b].data = buffer[out_buffer[b]].data;
      end
      if (out_op[b] == REQ_AMO) begin
        fifo_in[b].amo_op = buffer[out_buffer[b]].amo_op;
        fifo_in[b].amo_wide = buffer[out_buffer[b]].amo_wide;
        fifo_in[b].amo_offset = buffer[out_buffer[b]].amo_offset;
        fifo_in[b].amo_compare = buffer[out_buffer[b]].amo_compare;
      end
    end

    sea_fifo #(
        .T    (bank_req_t),
        .DEPTH(2)
    ) u_issue_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (out_valid[b]),
        .in_ready (fifo_ready[b]),
        .in_data  (fifo_in[b]),
        .out_valid(issue_valid[b]),
        .out_ready(issue_ready[b]),
        .out_data (issue_req[b]),
        .count    (issue_count[b])
    );
  end

  // store data buffer
  always_comb begin
    buffer_free  = 1'b0;
    buffer_index = '0;
    for (int i = BUFFERS - 1; i >= 0; i--) begin
      if (!buffer_valid[i]) begin
        buffer_free  = 1'b1;
        buffer_index = BUFFER_W'(i);
      end
    end
  end

  assign hit_buffer = merge_buffer[write_bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_valid <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (pop[b] && out_op[b] != REQ_LOAD) begin
          buffer_valid[out_buffer[b]] <= 1'b0;
        end
      end
      if (write_new) begin
        buffer_valid[buffer_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < BUFFERS; i++) begin
      if (write_new && buffer_index == BUFFER_W'(i)) begin
        buffer[i].mask        <= write_line.mask;
        buffer[i].data        <= write_line.data;
        buffer[i].amo_op      <= write_line.amo_op;
        buffer[i].amo_wide    <= write_line.amo_wide;
        buffer[i].amo_offset  <= write_line.amo_offset;
        buffer[i].amo_compare <= write_line.amo_compare;
      end else if (write_merge && hit_buffer == BUFFER_W'(i)) begin
        buffer[i].mask <= buffer[i].mask | write_line.mask;
        for (int j = 0; j < LINE_BYTES; j++) begin
          if (write_line.mask[j]) begin
            buffer[i].data[j*8+:8] <= write_line.data[j*8+:8];
          end
        end
      end
    end
  end

endmodule
