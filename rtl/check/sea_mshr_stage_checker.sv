module sea_mshr_stage_checker #(
    parameter int unsigned ENTRIES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic fifo_push,
    input logic pick_victim,
    input logic stage_hold,
    input logic read_beat_valid,
    input logic read_beat_ready,
    input logic read_beat_index
);

  localparam int unsigned REFUSALS = 3 * ENTRIES;
  localparam int unsigned COUNT_W = $clog2(REFUSALS + 2);

  // no new link request while a device memory line waits
  held_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push && !pick_victim |-> !stage_hold);

  refused_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_beat_valid && !read_beat_ready |=> stage_hold);

  // refusals of one line, at most a response and two beats for each entry
  logic [COUNT_W-1:0] refused_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_q <= '0;
    end else if (read_beat_valid && read_beat_ready && read_beat_index) begin
      refused_q <= '0;
    end else if (read_beat_valid && !read_beat_ready && 32'(refused_q) <= REFUSALS) begin
      refused_q <= refused_q + 1'b1;
    end
  end

  refusals_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(refused_q) <= REFUSALS);

endmodule
