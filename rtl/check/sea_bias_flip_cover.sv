module sea_bias_flip_cover
  import sea_devmem_pkg::*;
#(
    parameter int unsigned CONTEXT = CONTEXT_SW
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic busy,
    input logic start_target,
    input logic other_marks_page,
    input logic answer_error
);

  logic begin_flip;

  assign begin_flip = start && !busy;

  // flips each way from each context
  if (CONTEXT == CONTEXT_SW) begin : g_software
    c_flip_sw_to_host :
    cover property (@(posedge clk) disable iff (!rst_n) begin_flip && !start_target);
    c_flip_sw_to_device :
    cover property (@(posedge clk) disable iff (!rst_n) begin_flip && start_target);
    c_flip_sw_page_held_by_host_flip :
    cover property (@(posedge clk) disable iff (!rst_n) begin_flip && other_marks_page);
  end else begin : g_host
    // no host flip starts on a page that a software flip marks, so that case has no point
    c_flip_host_triggered :
    cover property (@(posedge clk) disable iff (!rst_n) begin_flip);
  end
  c_flip_table_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) busy && answer_error);

endmodule
