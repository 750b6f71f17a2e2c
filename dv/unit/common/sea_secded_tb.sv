module sea_secded_width_test #(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned WORDS  = 256
);

  localparam int unsigned CHECK_W = sea_pkg::secded_check_bits(DATA_W);
  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] data_in;
  logic [ CODE_W-1:0] code;
  logic [ CODE_W-1:0] code_in;
  logic [ DATA_W-1:0] data_out;
  logic [CHECK_W-1:0] syndrome;
  logic               single_error;
  logic               double_error;

  sea_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encoder (
      .data_in (data_in),
      .code_out(code)
  );

  sea_secded_dec #(
      .DATA_W(DATA_W)
  ) u_decoder (
      .code_in     (code_in),
      .data_out    (data_out),
      .syndrome    (syndrome),
      .single_error(single_error),
      .double_error(double_error)
  );

  // reference encoder: data fills the non-power-of-two positions in order
  function automatic logic [CODE_W-1:0] reference_code(logic [DATA_W-1:0] data);
    int unsigned position;
    int unsigned index;
    int unsigned position_xor;
    logic [HAMMING_W-1:0] hamming;
    logic overall;
    position = 1;
    index = 0;
    position_xor = 0;
    while (index < DATA_W) begin
      if ((position & (position - 1)) != 0) begin
        if (data[index]) begin
          position_xor ^= position;
        end
        index++;
      end
      position++;
    end
    hamming = HAMMING_W'(position_xor);
    overall = ^data ^ ^hamming;
    return {overall, hamming, data};
  endfunction

  // hamming position of a code bit, zero for the overall parity bit
  function automatic int unsigned code_position(int unsigned bit_index);
    int unsigned position;
    int unsigned index;
    if (bit_index >= DATA_W + HAMMING_W) return 0;
    if (bit_index >= DATA_W) return 1 << (bit_index - DATA_W);
    position = 1;
    index = 0;
    forever begin
      if ((position & (position - 1)) != 0) begin
        if (index == bit_index) return position;
        index++;
      end
      position++;
    end
  endfunction

  function automatic logic [DATA_W-1:0] random_word();
    logic [63:0] value;
    value = {$urandom(), $urandom()};
    case ($urandom_range(
        0, 7
    ))
      0: value = '0;
      1: value = '1;
      default: ;
    endcase
    return DATA_W'(value);
  endfunction

  task automatic run(output int unsigned errors);
    int unsigned decodes;
    int unsigned triples_outside;
    logic [DATA_W-1:0] word;
    errors = 0;
    decodes = 0;
    triples_outside = 0;
    for (int unsigned w = 0; w < WORDS; w++) begin
      word = random_word();
      data_in = word;
      #1;
      if (code !== reference_code(word)) begin
        if (errors < 8)
          $display(
              "encode mismatch width %0d data %h: %h vs %h",
              DATA_W,
              word,
              code,
              reference_code(
                  word
              )
          );
        errors++;
      end

      // clean word
      code_in = code;
      #1;
      decodes++;
      if (data_out !== word || syndrome !== '0 || single_error !== 1'b0 || double_error !== 1'b0)
      begin
        if (errors < 8) $display("clean decode wrong width %0d data %h", DATA_W, word);
        errors++;
      end

      // every single flip, data or check bit
      for (int unsigned i = 0; i < CODE_W; i++) begin
        code_in = code ^ (CODE_W'(1) << i);
        #1;
        decodes++;
        if (data_out !== word || single_error !== 1'b1 || double_error !== 1'b0 ||
            syndrome[CHECK_W-1] !== 1'b1) begin
          if (errors < 8) $display("single flip %0d missed width %0d data %h", i, DATA_W, word);
          errors++;
        end
      end

      // every pair of flips
      for (int unsigned i = 0; i < CODE_W; i++) begin
        for (int unsigned j = i + 1; j < CODE_W; j++) begin
          code_in = code ^ (CODE_W'(1) << i) ^ (CODE_W'(1) << j);
          #1;
          decodes++;
          if (single_error !== 1'b0 || double_error !== 1'b1 || syndrome[CHECK_W-1] !== 1'b0) begin
            if (errors < 8)
              $display("double flip %0d %0d missed width %0d data %h", i, j, DATA_W, word);
            errors++;
          end
        end
      end

      // triple flips: flagged when the syndrome points outside the code word
      for (int unsigned t = 0; t < 64; t++) begin
        int unsigned a;
        int unsigned b;
        int unsigned c;
        int unsigned position_xor;
        bit          outside;
        a = $urandom_range(0, CODE_W - 1);
        b = (a + $urandom_range(1, CODE_W - 1)) % CODE_W;
        do c = $urandom_range(0, CODE_W - 1); while (c == a || c == b);
        position_xor = code_position(a) ^ code_position(b) ^ code_position(c);
        outside = (position_xor > DATA_W + HAMMING_W);
        code_in = code ^ (CODE_W'(1) << a) ^ (CODE_W'(1) << b) ^ (CODE_W'(1) << c);
        #1;
        decodes++;
        if (outside) triples_outside++;
        if (single_error !== !outside || double_error !== outside ||
            syndrome !== {1'b1, HAMMING_W'(position_xor)}) begin
          if (errors < 8)
            $display("triple flip %0d %0d %0d wrong width %0d data %h", a, b, c, DATA_W, word);
          errors++;
        end
      end
    end
    $display("secded width %0d: %0d triples outside the code word", DATA_W, triples_outside);
    $display("secded width %0d: %0d words, %0d decodes, %0d errors", DATA_W, WORDS, decodes,
             errors);
  endtask

endmodule

module sea_secded_tb;

  sea_secded_width_test #(.DATA_W(8)) u_width8 ();
  // perfect codes: every syndrome names a position of the code word
  sea_secded_width_test #(.DATA_W(26)) u_width26 ();
  sea_secded_width_test #(.DATA_W(32)) u_width32 ();
  sea_secded_width_test #(.DATA_W(39)) u_width39 ();
  sea_secded_width_test #(.DATA_W(45)) u_width45 ();
  sea_secded_width_test #(.DATA_W(57)) u_width57 ();
  sea_secded_width_test #(.DATA_W(64)) u_width64 ();

  int unsigned errors;

  initial begin
    u_width8.run(errors);
    $display("TEST secded_8 %s", errors == 0 ? "PASS" : "FAIL");
    u_width26.run(errors);
    $display("TEST secded_26 %s", errors == 0 ? "PASS" : "FAIL");
    u_width32.run(errors);
    $display("TEST secded_32 %s", errors == 0 ? "PASS" : "FAIL");
    u_width39.run(errors);
    $display("TEST secded_39 %s", errors == 0 ? "PASS" : "FAIL");
    u_width45.run(errors);
    $display("TEST secded_45 %s", errors == 0 ? "PASS" : "FAIL");
    u_width57.run(errors);
    $display("TEST secded_57 %s", errors == 0 ? "PASS" : "FAIL");
    u_width64.run(errors);
    $display("TEST secded_64 %s", errors == 0 ? "PASS" : "FAIL");
    $finish;
  end

endmodule
