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
    input logic [FLIP_CONTEXTS-1:0]             check_ready,
    // each context's sequencer is waiting for its check
    input logic [FLIP_CONTEXTS-1:0]             checking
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

  // the model follows the sequencers
  checked_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (checked_q & checking) == '0 && (mark_valid & ~checked_q & ~checking) == '0);

  // both contexts may mark one page, but one of them waits at its check until the other ends
  flip_page_in_one_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mark_valid[CONTEXT_SW] && mark_valid[CONTEXT_HOST]
        && mark_page[CONTEXT_SW] == mark_page[CONTEXT_HOST] && checked_q == '1));

  // the one that waits is the software context, since a host flip never starts on a marked page
  flip_software_context_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mark_valid[CONTEXT_SW] && mark_valid[CONTEXT_HOST]
        && mark_page[CONTEXT_SW] == mark_page[CONTEXT_HOST] && checked_q[CONTEXT_SW]));

endmodule
