module sea_bank_op_arb
  import sea_pkg::*;
#(
    parameter  int unsigned INPUTS  = 3,
    localparam int unsigned INDEX_W = (INPUTS > 1) ? $clog2(INPUTS) : 1
) (
    input logic clk,
    input logic rst_n,

    sea_bank_op_if.bank seq [INPUTS],
    sea_bank_op_if.seq  bank
);

  localparam logic [INPUTS-1:0] MAINT_INPUT = INPUTS'(1) << OP_SRC_MAINT;

  logic     [ INPUTS-1:0] request;
  logic     [ INPUTS-1:0] flip_request;
  logic     [ INPUTS-1:0] candidates;
  logic     [ INPUTS-1:0] grant;
  // verilator lint_off UNUSEDSIGNAL
  // the one-hot grant selects the offer
  logic     [INDEX_W-1:0] grant_index;
  logic                   grant_valid;
  // verilator lint_on UNUSEDSIGNAL
  line_op_t [ INPUTS-1:0] offer;

  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    assign request[i]         = seq[i].valid;
    assign offer[i]           = seq[i].op;

    // a sequencer sees the bank's ready only while it is the one offered
    assign seq[i].ready       = grant[i] && bank.ready;

    // input i issues operations of source i, and gets back the done pulses of that source
    assign seq[i].done        = bank.done && bank.done_source == op_src_e'(i);
    assign seq[i].done_source = bank.done_source;
    assign seq[i].done_error  = bank.done_error;
  end

  // flip operations come first. a maintenance offer gives way to one, because maintenance may
  // not take the wait entry a flip needs and its offer would otherwise block the flip's for ever.
  // the pointer moves on only when the bank takes the offer, so a flip's offer is held until
  // taken
  assign flip_request = request & ~MAINT_INPUT;
  assign candidates   = (flip_request != '0) ? flip_request : request;

  sea_rr_arb #(
      .N(INPUTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (candidates),
      .advance    (bank.ready),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_comb begin
    bank.op = '0;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      if (grant[i]) bank.op = offer[i];
    end
  end

  assign bank.valid = request != '0;

endmodule
