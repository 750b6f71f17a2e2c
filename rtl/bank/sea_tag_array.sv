module sea_tag_array
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned SETS = 256,
    parameter int unsigned WAYS = 8,
    parameter int unsigned TAG_W = 32,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned ENTRY_W = TAG_W + TAG_FLAGS_W,
    localparam int unsigned CODE_W = ENTRY_W + secded_check_bits(ENTRY_W)
) (
    input logic clk,
    input logic rst_n,

    input  logic                                   read_enable,
    input  logic [SET_W-1:0]                       read_set,
    output logic [      1:0][WAYS-1:0][CODE_W-1:0] read_codes,

    input  logic                    write_enable,
    input  logic       [ SET_W-1:0] write_set,
    input  logic       [  WAYS-1:0] write_ways,
    input  tag_entry_t              write_entry,
    output logic       [CODE_W-1:0] write_code,

    input  logic       inject_arm,
    input  logic       inject_double,
    input  logic       inject_both,
    input  logic [6:0] inject_bit0,
    input  logic [6:0] inject_bit1,
    output logic       inject_applied
);

  logic [ENTRY_W-1:0] entry_bits;
  logic [ CODE_W-1:0] flip;
  logic               injected_q;
  logic               inject_now;
  logic [   WAYS-1:0] inject_way;

  assign entry_bits = {
    write_entry.tag[TAG_W-1:0],
    write_entry.pf_stream,
    write_entry.pf_src,
    write_entry.prefetched,
    write_entry.poison,
    write_entry.owner,
    write_entry.state
  };

  sea_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_encode (
      .data_in (entry_bits),
      .code_out(write_code)
  );

  // injection hits the lowest way written, in the first copy or in both, once per arm
  assign inject_now = inject_arm && !injected_q && write_enable;

  always_comb begin
    flip = '0;
    for (int unsigned b = 0; b < CODE_W; b++) begin
      if (7'(b) == inject_bit0 || (inject_double && 7'(b) == inject_bit1)) flip[b] = 1'b1;
    end
  end

  always_comb begin
    inject_way = '0;
    for (int w = int'(WAYS) - 1; w >= 0; w--) begin
      if (write_ways[w]) inject_way = WAYS'(1) << w;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) injected_q <= 1'b0;
    else if (inject_now) injected_q <= 1'b1;
    else if (!inject_arm) injected_q <= 1'b0;
  end

  assign inject_applied = inject_now;

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      logic [CODE_W-1:0] code;

      assign code = ((copy == 0 || inject_both) && inject_now && inject_way[w]) ? write_code ^ flip
                                                                          : write_code;

      sea_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(CODE_W)
      ) u_ram (
          .clk          (clk),
          .read_enable  (read_enable),
          .read_address (read_set),
          .read_data    (read_codes[copy][w]),
          .write_enable (write_enable && write_ways[w]),
          .write_address(write_set),
          .write_data   (code)
      );
    end
  end

endmodule
