module sea_secded_enc #(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = sea_pkg::secded_check_bits(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data_in,
    output logic [CODE_W-1:0] code_out
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;

  logic [HAMMING_W-1:0] hamming;
  logic                 overall;

  for (genvar j = 0; j < HAMMING_W; j++) begin : g_hamming
    localparam logic [DATA_W-1:0] MASK = DATA_W'(sea_secded_pkg::hamming_mask(DATA_W, j));
    assign hamming[j] = ^(data_in & MASK);
  end

  localparam logic [DATA_W-1:0] OVERALL_MASK = DATA_W'(sea_secded_pkg::overall_mask(DATA_W));
  assign overall  = ^(data_in & OVERALL_MASK);

  assign code_out = {overall, hamming, data_in};

  if (DATA_W < 8 || DATA_W > sea_secded_pkg::MAX_DATA_W) begin : g_bad_width
    $error("sea_secded_enc: DATA_W must be 8 to 64");
  end

endmodule
