module sea_rr_arb_checker #(
    parameter  int unsigned N       = 2,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W  = $clog2(N + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      N-1:0] req,
    input logic               advance,
    input logic [      N-1:0] grant,
    input logic [INDEX_W-1:0] grant_index,
    input logic               grant_valid
);

  localparam logic [WAIT_W-1:0] MOST_PASSED = WAIT_W'(N - 1);

  logic              taken;
  logic [WAIT_W-1:0] passed[N];

  assign taken = advance && grant_valid;

  // grants taken by others while a request is held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed <= '{default: '0};
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (taken && grant[i])) begin
          passed[i] <= '0;
        end else if (taken && passed[i] != '1) begin
          passed[i] <= passed[i] + 1'b1;
        end
      end
    end
  end

  grant_within_request :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0);

  grant_valid_is_any_request :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (req != '0));

  grant_given :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (grant != '0));

  grant_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_valid || grant[grant_index]);

  // a held request is granted before N - 1 other grants are taken
  for (genvar i = 0; i < N; i++) begin : g_requester
    wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) passed[i] <= MOST_PASSED);
  end

endmodule
