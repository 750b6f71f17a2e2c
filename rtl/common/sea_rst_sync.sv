module sea_rst_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [1:0] stages;

  // a low input clears both stages at once, so even a one-cycle reset holds the
  // output low for the two cycles after it
  always_ff @(posedge clk) begin
    if (!rst_n_in) begin
      stages <= '0;
    end else begin
      stages <= {stages[0], 1'b1};
    end
  end

  assign rst_n_out = stages[1];

endmodule
