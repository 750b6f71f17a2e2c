package sea_secded_pkg;

  localparam int unsigned MAX_DATA_W = 64;

  function automatic bit is_power_of_two(int unsigned value);
    return (value != 0) && ((value & (value - 1)) == 0);
  endfunction

  // hamming position of a data bit, check bits sit on the powers of two
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position;
    int unsigned seen;
    bit          check_bit;
    position  = 3;
    seen      = 0;
    check_bit = 1'b0;
    while (seen < index || check_bit) begin
      if (!check_bit) begin
        seen++;
      end
      position++;
      check_bit = is_power_of_two(position);
    end
    return position;
  endfunction

  // data bits covered by one hamming check bit
  function automatic logic [MAX_DATA_W-1:0] hamming_mask(int unsigned data_bits,
                                                         int unsigned check_index);
    logic [MAX_DATA_W-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < data_bits; i++) begin
      mask[i] = 1'((data_position(i) >> check_index) & 1);
    end
    return mask;
  endfunction

  // data bits that reach the overall parity an odd number of times
  function automatic logic [MAX_DATA_W-1:0] overall_mask(int unsigned data_bits);
    logic [MAX_DATA_W-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < data_bits; i++) begin
      mask[i] = ~^data_position(i);
    end
    return mask;
  endfunction

endpackage
