module sea_data_array
  import sea_pkg::*;
#(
    parameter  int unsigned SETS  = 256,
    parameter  int unsigned WAYS  = 8,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = $clog2(WAYS)
) (
    input logic clk,
    input logic rst_n,

    input  logic                                       enable,
    input  logic                                       write,
    input  logic [         SET_W-1:0]                  set,
    input  logic [         WAY_W-1:0]                  way,
    input  logic [WORDS_PER_LINE-1:0]                  word_enable,
    input  logic [        LINE_W-1:0]                  write_data,
    output logic [WORDS_PER_LINE-1:0][DATA_CODE_W-1:0] read_codes,

    input  logic                  inject_arm,
    input  logic                  inject_double,
    input  logic [WORD_IDX_W-1:0] inject_word,
    input  logic [           6:0] inject_bit0,
    input  logic [           6:0] inject_bit1,
    output logic                  inject_applied
);

  logic [WORDS_PER_LINE-1:0][WORD_W-1:0] words;
  logic [   DATA_CODE_W-1:0]             flip;
  logic                                  injected_q;
  logic                                  inject_now;

  assign words = write_data;

  always_comb begin
    flip = '0;
    for (int unsigned b = 0; b < DATA_CODE_W; b++) begin
      if (7'(b) == inject_bit0 || (inject_double && 7'(b) == inject_bit1)) flip[b] = 1'b1;
    end
  end

  // an armed injection waits for a write that covers its word
  assign inject_now = inject_arm && !injected_q && enable && write && word_enable[inject_word];

  always_ff @(posedge clk) begin
    if (!rst_n) injected_q <= 1'b0;
    else if (inject_now) injected_q <= 1'b1;
    else if (!inject_arm) injected_q <= 1'b0;
  end

  assign inject_applied = inject_now;

  for (genvar w = 0; w < WORDS_PER_LINE; w++) begin : g_word
    logic [DATA_CODE_W-1:0] code;
    logic [DATA_CODE_W-1:0] stored;

    sea_secded_enc #(
        .DATA_W(WORD_W)
    ) u_encode (
        .data_in (words[w]),
        .code_out(code)
    );

    assign stored = (inject_now && inject_word == WORD_IDX_W'(w)) ? code ^ flip : code;

    sea_ram_1p #(
        .DEPTH(SETS * WAYS),
        .WIDTH(DATA_CODE_W)
    ) u_ram (
        .clk       (clk),
        .enable    (enable && (!write || word_enable[w])),
        .write     (write),
        .address   ({set, way}),
        .write_data(stored),
        .read_data (read_codes[w])
    );
  end

endmodule
