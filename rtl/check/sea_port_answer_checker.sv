module sea_port_answer_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       first_valid,
    input logic       second_valid,
    input logic       second_ready,
    input logic       out_valid,
    input logic [1:0] count
);

  logic [2:0] expected_count;

  // reference occupancy: beats in on both lanes, one out a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_count <= '0;
    end else begin
      expected_count <= expected_count + 3'(first_valid) + 3'(second_valid && second_ready)
                        - 3'(out_valid);
    end
  end

  count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(count) == expected_count);

  never_over_one :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 2'd1);

  waiting_beat_goes_out :
  assert property (@(posedge clk) disable iff (!rst_n) count != 2'd0 |-> out_valid);

  full_takes_no_second :
  assert property (@(posedge clk) disable iff (!rst_n) count == 2'd1 |-> !second_ready);

endmodule
