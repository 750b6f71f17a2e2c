module sea_amo_alu
  import sea_pkg::*;
  import sea_bank_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // the alu reads only the operation and atomic fields
    input  pipe_req_t               req,
    // verilator lint_on UNUSEDSIGNAL
    input  wait_data_t              payload,
    input  logic       [LINE_W-1:0] line_in,
    // the old value and operand at the atomic's offset, selected a cycle earlier
    input  logic       [      63:0] old_operand,
    input  logic       [      63:0] operand,
    output logic       [LINE_W-1:0] line_out,
    output logic       [LINE_W-1:0] old_value
);

  logic [WORDS_PER_LINE-1:0][WORD_W-1:0] words;
  logic [WORDS_PER_LINE-1:0][WORD_W-1:0] operand_words;
  logic [WORDS_PER_LINE-1:0][WORD_W-1:0] result_words;
  logic [WORDS_PER_LINE-1:0][WORD_W-1:0] old_words;
  logic [    WORD_IDX_W-1:0]             low_word;
  logic [              63:0]             new_value;
  logic                                  compare_equal;

  assign words         = line_in;
  assign operand_words = payload.data;

  // the low word of a 64-bit operand sits at an even word
  assign low_word      = req.amo_wide ? {req.amo_offset[5:3], 1'b0} : req.amo_offset[5:2];

  // carry select: the upper half is added for both carries while the lower half settles,
  // so the add costs one 32-bit adder and a mux
  logic [WORD_W:0] sum_low;
  logic [WORD_W-1:0] sum_high_carry;
  logic [WORD_W-1:0] sum_high;
  logic [63:0] sum;

  assign sum_low        = {1'b0, old_operand[31:0]} + {1'b0, operand[31:0]};
  assign sum_high       = old_operand[63:32] + operand[63:32];
  assign sum_high_carry = old_operand[63:32] + operand[63:32] + WORD_W'(1);
  assign sum            = {sum_low[WORD_W] ? sum_high_carry : sum_high, sum_low[WORD_W-1:0]};

  always_comb begin
    compare_equal = req.amo_wide ? (old_operand == payload.amo_compare)
                                 : (old_operand[31:0] == payload.amo_compare[31:0]);
    unique case (req.amo_op)
      AMO_ADD:  new_value = sum;
      AMO_SWAP: new_value = operand;
      AMO_CAS:  new_value = compare_equal ? operand : old_operand;
      default:  new_value = old_operand;
    endcase

    result_words = words;
    old_words    = '0;
    if (req.op == REQ_AMO) begin
      result_words[low_word] = new_value[31:0];
      old_words[low_word]    = old_operand[31:0];
      if (req.amo_wide) begin
        result_words[low_word|WORD_IDX_W'(1)] = new_value[63:32];
        old_words[low_word|WORD_IDX_W'(1)]    = old_operand[63:32];
      end
    end else begin
      for (int unsigned b = 0; b < LINE_BYTES; b++) begin
        if (payload.mask[b]) result_words[b/4][(b%4)*8+:8] = operand_words[b/4][(b%4)*8+:8];
      end
    end
  end

  assign line_out  = result_words;
  assign old_value = old_words;

endmodule
