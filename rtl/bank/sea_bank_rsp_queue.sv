module sea_bank_rsp_queue
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned DEPTH   = 10,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                   in_valid,
    input rsp_head_t              in_head,
    input logic      [LINE_W-1:0] in_data,

    output logic      out_valid,
    input  logic      out_ready,
    output bank_rsp_t out_rsp,

    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  rsp_head_t                      head_q      [DEPTH];
  logic      [         PTR_W-1:0] write_ptr_q;
  logic      [         PTR_W-1:0] read_ptr_q;
  logic      [        LINE_W-1:0] ram_data;

  logic                           load;
  logic                           pop;
  logic      [BEATS_PER_LINE-1:0] left;
  logic      [BEATS_PER_LINE-1:0] left_q;
  logic                           beat;
  logic                           out_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // the beats field is spent by the time the head reaches the output
  rsp_head_t                      out_head_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                           out_beat_q;
  logic                           out_last_q;

  // headers in flops, lines in the ram at the same slot
  always_ff @(posedge clk) begin
    if (in_valid) head_q[write_ptr_q] <= in_head;
  end

  sea_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(LINE_W),
      .FLOP_BITS(RAM_FLOP_BITS_MAX)
  ) u_ram (
      .clk          (clk),
      .read_enable  (load),
      .read_address (read_ptr_q),
      .read_data    (ram_data),
      .write_enable (in_valid),
      .write_address(write_ptr_q),
      .write_data   (in_data)
  );

  // output stage: one beat a cycle from the head entry; its last beat pops it
  assign load = count != '0 && (!out_valid_q || out_ready);
  assign left = (left_q != '0) ? left_q : head_q[read_ptr_q].beats;
  assign beat = !left[0];
  assign pop  = load && (left == 2'b01 || left == 2'b10);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count       <= '0;
      left_q      <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (in_valid) write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
      count <= count + COUNT_W'(in_valid) - COUNT_W'(pop);
      if (load) begin
        left_q      <= pop ? '0 : left & ~2'b01;
        out_valid_q <= 1'b1;
      end else if (out_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_head_q <= head_q[read_ptr_q];
      out_beat_q <= beat;
      out_last_q <= pop;
    end
  end

  assign out_valid    = out_valid_q;
  assign out_rsp.port = out_head_q.port;
  assign out_rsp.txn  = out_head_q.txn;
  assign out_rsp.kind = out_head_q.kind;
  assign out_rsp.resp = out_head_q.resp;
  assign out_rsp.beat = out_beat_q;
  assign out_rsp.last = out_last_q;
  assign out_rsp.data = out_beat_q ? ram_data[BEAT_W+:BEAT_W] : ram_data[0+:BEAT_W];

endmodule
