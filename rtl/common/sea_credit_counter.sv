module sea_credit_counter #(
    parameter int unsigned MAX = 16,
    localparam int unsigned COUNT_W = $clog2(MAX + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               load,
    input  logic [COUNT_W-1:0] load_value,
    input  logic               spend,
    input  logic               give,
    output logic [COUNT_W-1:0] count,
    output logic               available
);

  assign available = (count != '0);

  // load overrides a spend or give in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (load) begin
      count <= load_value;
    end else if (give && !spend) begin
      count <= count + 1'b1;
    end else if (spend && !give) begin
      count <= count - 1'b1;
    end
  end

endmodule
