module sea_rr_arb_formal #(
    parameter  int unsigned N       = 3,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               grant_valid;
  logic               reset_seen = 1'b0;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  starts_in_reset :
  assume property (@(posedge clk) reset_seen || !rst_n);

  sea_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  sea_rr_arb_checker #(
      .N(N)
  ) u_checker (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

endmodule
