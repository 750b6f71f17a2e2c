module sea_bank_skid #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  logic main_valid_q;
  logic skid_valid_q;
  T     main_q;
  T     skid_q;
  logic push;
  logic pop;
  logic load_main;

  // both sides see flops only: the input is ready while the second register is empty, and the
  // head always sits in the first
  assign in_ready  = !skid_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_q;

  assign push      = in_valid && in_ready;
  assign pop       = main_valid_q && out_ready;
  assign load_main = pop || !main_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (load_main) main_valid_q <= skid_valid_q || push;
      if (load_main) skid_valid_q <= 1'b0;
      else if (push) skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_main) main_q <= skid_valid_q ? skid_q : in_data;
    if (push && !load_main) skid_q <= in_data;
  end

endmodule
