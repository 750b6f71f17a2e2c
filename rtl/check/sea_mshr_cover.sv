module sea_mshr_cover #(
    parameter int unsigned ENTRIES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES-1:0] sent,
    input logic [ENTRIES-1:0] marked,
    input logic               retry,
    input logic               all_busy
);

  // misses of a page that a flip marks: one already sent, one held back by the mark
  c_flip_meets_sent_miss :
  cover property (@(posedge clk) disable iff (!rst_n) |(valid & sent & marked));
  c_flip_holds_unsent_miss :
  cover property (@(posedge clk) disable iff (!rst_n) |(valid & ~sent & marked));
  c_retry_reissue :
  cover property (@(posedge clk) disable iff (!rst_n) retry);
  c_every_mshr_busy :
  cover property (@(posedge clk) disable iff (!rst_n) all_busy);

endmodule
