module sea_secded_dec #(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = sea_pkg::secded_check_bits(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [ CODE_W-1:0] code_in,
    output logic [ DATA_W-1:0] data_out,
    output logic [CHECK_W-1:0] syndrome,
    output logic               single_error,
    output logic               double_error
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam int unsigned LAST_POSITION = CODE_W - 1;

  logic [   DATA_W-1:0] data_received;
  logic [HAMMING_W-1:0] hamming_received;
  logic [HAMMING_W-1:0] hamming_syndrome;
  logic                 parity_error;
  logic                 position_valid;

  assign data_received    = code_in[DATA_W-1:0];
  assign hamming_received = code_in[DATA_W+:HAMMING_W];

  // syndrome
  for (genvar j = 0; j < HAMMING_W; j++) begin : g_syndrome
    localparam logic [DATA_W-1:0] MASK = DATA_W'(sea_secded_pkg::hamming_mask(DATA_W, j));
    assign hamming_syndrome[j] = ^(data_received & MASK) ^ hamming_received[j];
  end

  assign parity_error = ^code_in;
  assign syndrome     = {parity_error, hamming_syndrome};

  // an odd error count that points past the code word is three or more flips
  if ((2 ** HAMMING_W) - 1 > LAST_POSITION) begin : g_position_check
    assign position_valid = (hamming_syndrome <= HAMMING_W'(LAST_POSITION));
  end else begin : g_position_full
    assign position_valid = 1'b1;
  end

  assign single_error = parity_error & position_valid;
  assign double_error = (!parity_error && hamming_syndrome != '0) ||
      (parity_error && !position_valid);

  // correction
  for (genvar i = 0; i < DATA_W; i++) begin : g_correct
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(sea_secded_pkg::data_position(i));
    assign data_out[i] = data_received[i] ^ (parity_error && hamming_syndrome == POSITION);
  end

  if (DATA_W < 8 || DATA_W > sea_secded_pkg::MAX_DATA_W) begin : g_bad_width
    $error("sea_secded_dec: DATA_W must be 8 to 64");
  end

endmodule
