module sea_bias_flip_checker
  import sea_pkg::*;
#(
    parameter int unsigned BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                                                 busy,
    input logic [                   BANKS-1:0]                  op_valid,
    input logic [                   BANKS-1:0]                  op_ready,
    input logic [                   BANKS-1:0][LINE_ADDR_W-1:0] op_line,
    input logic [                   BANKS-1:0]                  op_done,
    input logic [$clog2(LINES_PER_PAGE+1)-1:0]                  done_count
);

  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  dones_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(done_count) <= LINES_PER_PAGE);

  ops_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid != '0 |-> busy);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    op_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        op_valid[b] && !op_ready[b] |=> op_valid[b] && $stable(
        op_line[b]
    ));

    if (BANKS > 1) begin : g_owner
      op_to_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          op_valid[b] |-> op_line[b][BANK_W-1:0] == BANK_W'(b));
    end
  end

endmodule
