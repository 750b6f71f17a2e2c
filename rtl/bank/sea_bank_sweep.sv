module sea_bank_sweep #(
    parameter  int unsigned SETS  = 256,
    localparam int unsigned SET_W = $clog2(SETS)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          write_valid,
    output logic [             SET_W-1:0] write_set,
    output logic                          done,
    output logic [sea_pkg::SET_IDX_W-1:0] swept
);

  logic [SET_W:0] count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) count_q <= '0;
    else if (write_valid) count_q <= count_q + 1'b1;
  end

  assign write_valid = count_q < (SET_W + 1)'(SETS);
  assign write_set   = count_q[SET_W-1:0];
  assign done        = !write_valid;
  assign swept       = sea_pkg::SET_IDX_W'(count_q);

endmodule
