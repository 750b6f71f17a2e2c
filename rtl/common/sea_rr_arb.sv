module sea_rr_arb #(
    parameter int unsigned N = 2,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] req,
    input  logic               advance,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] grant_index,
    output logic               grant_valid
);

  // requesters at or above the pointer come first
  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req   = req & priority_mask;
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant  = req & (~req + 1'b1);
  assign grant        = (masked_req != '0) ? masked_grant : plain_grant;
  assign grant_valid  = (req != '0);

  // one-hot to index
  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      grant_index |= grant[i] ? INDEX_W'(i) : '0;
    end
  end

  // pointer moves just past the winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (advance && grant_valid) begin
      priority_mask <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
