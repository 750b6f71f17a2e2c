module sea_rst_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [1:0] stages;

  // these flops make the reset and carry none
  always_ff @(posedge clk) begin
    stages <= {stages[0], rst_n_in};
  end

  assign rst_n_out = stages[1];

endmodule
