module sea_bias_context_formal_checker
  import sea_pkg::*;
  import sea_devmem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [FLIP_CONTEXTS-1:0]             mark_valid,
    input logic [FLIP_CONTEXTS-1:0][PAGE_W-1:0] mark_page,
    // the bias check that lets a context start work on its page
    input logic [FLIP_CONTEXTS-1:0]             check_valid,
    input logic [FLIP_CONTEXTS-1:0]             check_ready
);

  logic [FLIP_CONTEXTS-1:0] checked_q;

  // contexts past their check, until they end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_q <= '0;
    end else begin
      checked_q <= (checked_q | (check_valid & check_ready)) & mark_valid;
    end
  end

  // both contexts may mark one page, but only one of them works on it
  flip_page_in_one_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mark_valid[CONTEXT_SW] && mark_valid[CONTEXT_HOST]
        && mark_page[CONTEXT_SW] == mark_page[CONTEXT_HOST] && checked_q != '0));

endmodule
