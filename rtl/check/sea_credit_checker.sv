module sea_credit_checker #(
    parameter int unsigned MAX = 16,
    localparam int unsigned COUNT_W = $clog2(MAX + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               load,
    input logic [COUNT_W-1:0] load_value,
    input logic               spend,
    input logic               give,
    input logic [COUNT_W-1:0] count,
    input logic               available
);

  localparam logic [COUNT_W-1:0] LIMIT = COUNT_W'(MAX);

  logic [COUNT_W-1:0] expected_count;

  // reference count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_count <= '0;
    end else if (load) begin
      expected_count <= load_value;
    end else begin
      expected_count <= expected_count + COUNT_W'(give) - COUNT_W'(spend);
    end
  end

  count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count == expected_count);

  no_spend_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !(spend && !load) || count != '0);

  no_give_at_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(give && !spend && !load) || count != LIMIT);

  // a limit of all ones cannot be exceeded
  if (MAX + 1 < 2 ** COUNT_W) begin : g_range
    load_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) !load || load_value <= LIMIT);

    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= LIMIT);
  end

  available_is_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) available == (count != '0));

endmodule
