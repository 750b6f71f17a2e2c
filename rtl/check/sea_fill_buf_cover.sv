module sea_fill_buf_cover #(
    parameter  int unsigned FILLS   = 8,
    localparam int unsigned INDEX_W = $clog2(FILLS)
) (
    input logic clk,
    input logic rst_n,

    input logic               park,
    input logic               retry,
    input logic [INDEX_W-1:0] retry_fill,
    input logic [  FILLS-1:0] parked,
    input logic               snoop_done,
    input logic [INDEX_W-1:0] active_index,
    input logic               handoff,
    input logic               install,
    input logic               detached,
    input logic               offer_cancel
);

  // a parked snoop leaves on a retry or is answered after the grant
  c_parked_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) park);
  c_parked_snoop_released_by_retry :
  cover property (@(posedge clk) disable iff (!rst_n) retry && parked[retry_fill]);
  c_parked_snoop_answered_after_grant :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_done && parked[active_index]);

  // an offered install leaves the engine to the next entry, installs later or is cancelled
  c_install_handed_off :
  cover property (@(posedge clk) disable iff (!rst_n) handoff);
  c_install_after_handoff :
  cover property (@(posedge clk) disable iff (!rst_n) install && detached);
  c_handed_off_install_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) offer_cancel);

endmodule
