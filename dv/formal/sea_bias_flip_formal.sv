module sea_bias_flip_formal
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter int unsigned BANKS   = 2,
    parameter int unsigned CONTEXT = CONTEXT_SW
) (
    input logic clk,
    input logic rst_n,

    input logic              start,
    input logic [PAGE_W-1:0] start_page,
    input logic              start_target,
    input logic              other_marks_page,

    input logic request_ready,
    input logic answer_valid,
    input logic answer_device,
    input logic answer_error,
    input logic answer_failed,
    input logic table_done,

    input logic [BANKS-1:0] op_ready,
    input logic [BANKS-1:0] op_done,

    input logic acquire_ready,
    input logic bias_grant,
    input logic grant_ack_ready
);

  logic                                             busy;
  logic                                             mark_valid;
  logic          [     PAGE_W-1:0]                  mark_page;
  logic                                             mark_target;
  logic                                             finish;
  logic                                             request_valid;
  bias_request_t                                    request;
  logic          [      BANKS-1:0]                  op_valid;
  logic          [      BANKS-1:0][LINE_ADDR_W-1:0] op_line;
  logic                                             acquire_valid;
  logic          [LINE_ADDR_W-1:0]                  acquire_line;
  logic                                             grant_ack_valid;
  logic                                             reset_seen = 1'b0;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  starts_in_reset :
  assume property (@(posedge clk) reset_seen || !rst_n);

  sea_bias_flip #(
      .BANKS  (BANKS),
      .CONTEXT(CONTEXT)
  ) u_flip (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .start_page      (start_page),
      .start_target    (start_target),
      .other_marks_page(other_marks_page),
      .busy            (busy),
      .mark_valid      (mark_valid),
      .mark_page       (mark_page),
      .mark_target     (mark_target),
      .finish          (finish),
      .request_valid   (request_valid),
      .request_ready   (request_ready),
      .request         (request),
      .answer_valid    (answer_valid),
      .answer_device   (answer_device),
      .answer_error    (answer_error),
      .answer_failed   (answer_failed),
      .table_done      (table_done),
      .op_valid        (op_valid),
      .op_ready        (op_ready),
      .op_line         (op_line),
      .op_done         (op_done),
      .acquire_valid   (acquire_valid),
      .acquire_ready   (acquire_ready),
      .acquire_line    (acquire_line),
      .bias_grant      (bias_grant),
      .grant_ack_valid (grant_ack_valid),
      .grant_ack_ready (grant_ack_ready)
  );

  bind sea_bias_flip sea_bias_flip_formal_checker #(
      .BANKS        (BANKS),
      .ASSUME_INPUTS(1'b1)
  ) u_formal_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .busy          (busy),
      .finish        (finish),
      .mark_page     (mark_page),
      .restart       (restart),
      .request_valid (request_valid),
      .request_ready (request_ready),
      .request_update(request.update),
      .answer_valid  (answer_valid),
      .answer_error  (answer_error),
      .table_done    (table_done),
      .op_valid      (op_valid),
      .op_ready      (op_ready),
      .op_line       (op_line),
      .op_done       (op_done)
  );

endmodule
