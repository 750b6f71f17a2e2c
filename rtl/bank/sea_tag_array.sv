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

    input logic                   write_enable,
    input logic       [SET_W-1:0] write_set,
    input logic       [ WAYS-1:0] write_ways,
    input tag_entry_t [ WAYS-1:0] write_entries,

    input  logic       inject_arm,
    input  logic       inject_double,
    input  logic       inject_both_copies,
    input  logic [6:0] inject_bit0,
    input  logic [6:0] inject_bit1,
    output logic       inject_applied
);

  logic [  WAYS-1:0][ENTRY_W-1:0] entry_bits;
  logic [  WAYS-1:0][ENTRY_W-1:0] entry_bits_q;
  logic                           write_q;
  logic [ SET_W-1:0]              write_set_q;
  logic [  WAYS-1:0]              write_ways_q;
  logic [  WAYS-1:0][ CODE_W-1:0] write_code;
  logic [CODE_W-1:0]              flip;
  logic [CODE_W-1:0]              flip_next;
  logic                           injected_q;
  logic                           inject_take;
  logic                           inject_now;
  logic                           inject_both;
  logic [  WAYS-1:0]              inject_way;

  // each way takes its own entry, so one write can repair every way of a set
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      entry_bits[w] = {
        write_entries[w].tag[TAG_W-1:0],
        write_entries[w].pf_stream,
        write_entries[w].pf_src,
        write_entries[w].prefetched,
        write_entries[w].poison,
        write_entries[w].owner,
        write_entries[w].state
      };
    end
  end

  // the rams take a write a cycle after the port, from flops, so the port's muxes stay off
  // the macro pins and the encoder off s3's paths. the lookup patches the write in flight
  // into its reads
  always_ff @(posedge clk) begin
    if (!rst_n) write_q <= 1'b0;
    else write_q <= write_enable;
  end

  always_ff @(posedge clk) begin
    write_set_q  <= write_set;
    write_ways_q <= write_ways;
    entry_bits_q <= entry_bits;
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_encode
    sea_secded_enc #(
        .DATA_W(ENTRY_W)
    ) u_encode (
        .data_in (entry_bits_q[w]),
        .code_out(write_code[w])
    );
  end

  // injection hits the lowest way of the first write at the port after the arm, in the first
  // copy or in both, once per arm. it is chosen at the port and goes to the rams with the write
  assign inject_take = inject_arm && !injected_q && write_enable;

  always_comb begin
    flip_next = '0;
    for (int unsigned b = 0; b < CODE_W; b++) begin
      if (7'(b) == inject_bit0 || (inject_double && 7'(b) == inject_bit1)) flip_next[b] = 1'b1;
    end
  end

  always_comb begin
    inject_way = '0;
    for (int w = int'(WAYS) - 1; w >= 0; w--) begin
      if (write_ways_q[w]) inject_way = WAYS'(1) << w;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      injected_q <= 1'b0;
      inject_now <= 1'b0;
    end else begin
      inject_now <= inject_take;
      if (inject_take) injected_q <= 1'b1;
      else if (!inject_arm) injected_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    flip        <= flip_next;
    inject_both <= inject_both_copies;
  end

  assign inject_applied = inject_take;

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      logic [CODE_W-1:0] code;

      assign code = ((copy == 0 || inject_both) && inject_now && inject_way[w])
                    ? write_code[w] ^ flip : write_code[w];

      sea_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(CODE_W)
      ) u_ram (
          .clk          (clk),
          .read_enable  (read_enable),
          .read_address (read_set),
          .read_data    (read_codes[copy][w]),
          .write_enable (write_q && write_ways_q[w]),
          .write_address(write_set_q),
          .write_data   (code)
      );
    end
  end

endmodule
