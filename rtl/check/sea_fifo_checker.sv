module sea_fifo_checker #(
    parameter  int unsigned DATA_W  = 1,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [ DATA_W-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic               push;
  logic               pop;
  logic               stall;
  logic [COUNT_W-1:0] expected_count;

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

  count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count == expected_count);

  // a full count of all ones cannot go out of range
  if (DEPTH + 1 < 2 ** COUNT_W) begin : g_range
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= FULL);
  end

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count != FULL);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  ready_is_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != FULL));

  valid_is_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));

  // head entry waits unchanged for its pop
  head_held :
  assert property (@(posedge clk) disable iff (!rst_n) stall |=> out_valid && $stable(out_data));

endmodule
