module sea_err_log
  import sea_pkg::*;
#(
    parameter  int unsigned REPORTERS = 5,
    localparam int unsigned COUNT_W   = 32
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [REPORTERS-1:0] report_valid,
    input  err_report_t                 report              [REPORTERS],
    input  logic                        clear_record,
    input  logic                        clear_ce_count,
    input  logic                        clear_ue_count,
    output logic                        record_valid,
    output logic                        record_overflow,
    input  logic                        report_lost,
    input  logic                        clear_lost,
    output logic                        record_lost,
    output logic                        record_uncorrectable,
    output err_report_t                 record,
    output logic        [  COUNT_W-1:0] ce_count,
    output logic        [  COUNT_W-1:0] ue_count,
    output logic                        ue_seen
);

  // a report carries up to 2^WAY_IDX_W events, a tag error in every way of a set
  localparam int unsigned INCR_W = $clog2(REPORTERS * (1 << WAY_IDX_W) + 1);

  logic        [REPORTERS-1:0] is_ce;
  logic        [REPORTERS-1:0] is_ue;
  logic        [REPORTERS-1:0] has_ue;
  logic        [REPORTERS-1:0] first_mask;
  err_report_t                 first_report;
  logic        [   INCR_W-1:0] ce_reports;
  logic        [   INCR_W-1:0] ue_reports;

  logic                        any;
  logic                        several;
  logic        [   INCR_W-1:0] ce_incr_q;
  logic        [   INCR_W-1:0] ue_incr_q;
  logic        [    COUNT_W:0] ce_sum;
  logic        [    COUNT_W:0] ue_sum;
  logic                        capture;

  function automatic logic kind_correctable(err_type_e kind);
    return (kind == ERR_TAG_CE) || (kind == ERR_DATA_CE);
  endfunction

  // all kinds but the two correctable ones count as uncorrectable
  function automatic logic kind_uncorrectable(err_type_e kind);
    return !kind_correctable(kind);
  endfunction

  // classify and pick the lowest reporter
  always_comb begin
    ce_reports   = '0;
    ue_reports   = '0;
    first_report = '0;
    for (int i = 0; i < REPORTERS; i++) begin
      is_ce[i]   = report_valid[i] && kind_correctable(report[i].kind);
      is_ue[i]   = report_valid[i] && kind_uncorrectable(report[i].kind);
      has_ue[i]  = is_ue[i] || (report_valid[i] && report[i].more_ue != '0);
      ce_reports = ce_reports + INCR_W'(is_ce[i]);
      ue_reports = ue_reports + INCR_W'(is_ue[i]);
      if (report_valid[i]) begin
        ce_reports = ce_reports + INCR_W'(report[i].more_ce);
        ue_reports = ue_reports + INCR_W'(report[i].more_ue);
      end
    end
    first_mask = report_valid & (~report_valid + 1'b1);
    for (int i = 0; i < REPORTERS; i++) begin
      if (first_mask[i]) begin
        first_report = report[i];
      end
    end
  end

  assign any = (report_valid != '0);
  assign several = ((report_valid & ~first_mask) != '0) || first_report.more_ce != '0
                   || first_report.more_ue != '0;

  // counts and the interrupt follow one cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ce_incr_q <= '0;
      ue_incr_q <= '0;
      ue_seen   <= 1'b0;
    end else begin
      ce_incr_q <= ce_reports;
      ue_incr_q <= ue_reports;
      ue_seen   <= (has_ue != '0);
    end
  end

  // first error record, a new error beats a clear
  assign capture = any && (!record_valid || clear_record);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid         <= 1'b0;
      record_overflow      <= 1'b0;
      record_uncorrectable <= 1'b0;
    end else if (capture) begin
      record_valid         <= 1'b1;
      record_overflow      <= several;
      record_uncorrectable <= kind_uncorrectable(first_report.kind);
    end else if (clear_record) begin
      record_valid         <= 1'b0;
      record_overflow      <= 1'b0;
      record_uncorrectable <= 1'b0;
    end else if (any) begin
      record_overflow <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record <= '0;
    end else if (capture) begin
      record <= first_report;
    end else if (clear_record) begin
      record <= '0;
    end
  end

  // sticky drop of a report that found its bank's queue full; a drop beats a clear
  always_ff @(posedge clk) begin
    if (!rst_n) record_lost <= 1'b0;
    else if (report_lost) record_lost <= 1'b1;
    else if (clear_lost) record_lost <= 1'b0;
  end

  // saturating counts
  assign ce_sum = {1'b0, ce_count} + (COUNT_W + 1)'(ce_incr_q);
  assign ue_sum = {1'b0, ue_count} + (COUNT_W + 1)'(ue_incr_q);

  always_ff @(posedge clk) begin
    if (!rst_n || clear_ce_count) begin
      ce_count <= '0;
    end else begin
      ce_count <= ce_sum[COUNT_W] ? '1 : ce_sum[COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_ue_count) begin
      ue_count <= '0;
    end else begin
      ue_count <= ue_sum[COUNT_W] ? '1 : ue_sum[COUNT_W-1:0];
    end
  end

endmodule
