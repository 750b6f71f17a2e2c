module sea_fifo_formal #(
    parameter  int unsigned DEPTH   = 3,
    parameter  int unsigned DATA_W  = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              in_valid,
    input logic [DATA_W-1:0] in_data,
    input logic              out_ready
);

  logic               in_ready;
  logic               out_valid;
  logic [ DATA_W-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic               reset_seen = 1'b0;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  starts_in_reset :
  assume property (@(posedge clk) reset_seen || !rst_n);

  sea_fifo #(
      .T    (logic [DATA_W-1:0]),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  sea_fifo_checker #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
  ) u_checker (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

endmodule
