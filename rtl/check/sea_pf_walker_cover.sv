module sea_pf_walker_cover
  import sea_pf_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           answer_valid,
    input answer_status_e answer_status,
    input logic           null_pointer,
    input logic           unmapped,
    input logic           hint_dropped
);

  // pointers that end a branch, and answers a bank could not give
  c_walker_null_pointer :
  cover property (@(posedge clk) disable iff (!rst_n)
    answer_valid && answer_status == ANSWER_OK && null_pointer);
  c_walker_unmapped_pointer :
  cover property (@(posedge clk) disable iff (!rst_n) unmapped);
  c_walker_probe_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
    answer_valid && answer_status == ANSWER_DROPPED);
  c_walker_probe_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n)
    answer_valid && answer_status == ANSWER_POISON);
  c_walker_hint_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) hint_dropped);

endmodule
