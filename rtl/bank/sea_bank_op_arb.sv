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
  logic     [ INPUTS-1:0] maint_request;
  logic     [ INPUTS-1:0] candidates;
  logic     [ INPUTS-1:0] grant;
  logic     [ INPUTS-1:0] seq_ready;
  logic                   held_q;
  logic     [ INPUTS-1:0] held_grant_q;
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
    assign seq_ready[i]       = grant[i] && bank.ready;
    assign seq[i].ready       = seq_ready[i];
    assign seq[i].maint_room  = bank.maint_room;

    // input i issues operations of source i, and gets back the done pulses of that source
    assign seq[i].done        = bank.done && bank.done_source == op_src_e'(i);
    assign seq[i].done_source = bank.done_source;
    assign seq[i].done_error  = bank.done_error;
  end

  // flip operations come first, and maintenance is offered only while the bank has room for
  // it, so that a maintenance offer never stands in front of a flip's for longer than the bank
  // takes to accept it. an offer stays until the bank takes it
  assign flip_request = request & ~MAINT_INPUT;
  assign maint_request = request & MAINT_INPUT & {INPUTS{bank.maint_room}};
  assign candidates    = held_q ? (held_grant_q & request) : (flip_request != '0) ? flip_request
                       : maint_request;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= bank.valid && !bank.ready;
    end
  end

  always_ff @(posedge clk) begin
    held_grant_q <= grant;
  end

  always_comb begin
    bank.op = '0;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      if (grant[i]) bank.op = offer[i];
    end
  end

  assign bank.valid = grant != '0;

endmodule
