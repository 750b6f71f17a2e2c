module sea_fifo_checker #(
    parameter  int unsigned DATA_W  = 1,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               in_valid,
    input logic               in_ready,
    input logic [ DATA_W-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [ DATA_W-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic               push;
  logic               pop;
  logic               stall;
  logic [COUNT_W-1:0] expected_count;
  logic [ DATA_W-1:0] expected_data  [DEPTH];
  logic [  PTR_W-1:0] expected_head;
  logic [  PTR_W-1:0] expected_tail;
  logic [ DATA_W-1:0] expected_out;
  logic               stall_q;
  logic [ DATA_W-1:0] stalled_data;

  assign push  = in_valid && in_ready;
  assign pop   = out_valid && out_ready;
  assign stall = out_valid && !out_ready && !flush;

  // reference occupancy
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      expected_count <= '0;
    end else begin
      expected_count <= expected_count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // reference queue
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      expected_head <= '0;
      expected_tail <= '0;
    end else begin
      if (push) begin
        expected_tail <= (expected_tail == LAST) ? '0 : expected_tail + 1'b1;
      end
      if (pop) begin
        expected_head <= (expected_head == LAST) ? '0 : expected_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      expected_data[expected_tail] <= in_data;
    end
  end

  assign expected_out = expected_data[expected_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= stall;
    end
    stalled_data <= out_data;
  end

  // every property is one expression over this state, so the formal flow reads the same lines
  count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count == expected_count);

  // a full count of all ones cannot go out of range
  if (DEPTH + 1 < 2 ** COUNT_W) begin : g_range
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= FULL);
  end

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !push || count != FULL);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || count != '0);

  ready_is_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != FULL));

  valid_is_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));

  // head entry waits unchanged for its pop
  head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stall_q || (out_valid && out_data == stalled_data));

  // nothing lost, duplicated or reordered
  head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid || out_data == expected_out);

endmodule
