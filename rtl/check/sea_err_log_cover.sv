module sea_err_log_cover
  import sea_pkg::*;
#(
    parameter int unsigned REPORTERS = 5
) (
    input logic clk,
    input logic rst_n,

    input logic        [REPORTERS-1:0] report_valid,
    input err_report_t                 report         [REPORTERS],
    input logic                        record_overflow
);

  logic [ERR_BIAS_TABLE:0] kind_seen;

  always_comb begin
    kind_seen = '0;
    for (int unsigned r = 0; r < REPORTERS; r++) begin
      if (report_valid[r] && report[r].kind <= ERR_BIAS_TABLE) kind_seen[report[r].kind] = 1'b1;
    end
  end

  // every error type reported, and the overflow of the log
  c_err_tag_ce :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[ERR_TAG_CE]);
  c_err_tag_ue :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[ERR_TAG_UE]);
  c_err_data_ce :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[ERR_DATA_CE]);
  c_err_data_ue :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[ERR_DATA_UE]);
  c_err_poison :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[ERR_POISON]);
  c_err_protocol :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[ERR_PROTOCOL]);
  c_err_decode :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[ERR_DECODE]);
  c_err_bias_table :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[ERR_BIAS_TABLE]);
  c_err_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(record_overflow));

endmodule
