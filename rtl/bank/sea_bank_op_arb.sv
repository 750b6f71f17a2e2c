module sea_bank_op_arb
  import sea_pkg::*;
#(
    parameter  int unsigned INPUTS    = 3,
    // flip operations taken after a maintenance operation before the next one's turn
    parameter  int unsigned FLIP_RUN  = 4,
    localparam int unsigned INDEX_W   = (INPUTS > 1) ? $clog2(INPUTS) : 1,
    localparam int unsigned FLIP_RUN_W = $clog2(FLIP_RUN + 1)
) (
    input logic clk,
    input logic rst_n,

    sea_bank_op_if.bank seq [INPUTS],
    sea_bank_op_if.seq  bank
);

  localparam logic [INPUTS-1:0] MAINT_INPUT = INPUTS'(1) << OP_SRC_MAINT;

  logic     [    INPUTS-1:0] request;
  logic     [    INPUTS-1:0] flip_request;
  logic     [    INPUTS-1:0] maint_request;
  logic     [    INPUTS-1:0] candidates;
  logic     [    INPUTS-1:0] grant;
  logic     [    INPUTS-1:0] seq_ready;
  logic                      held_q;
  logic     [    INPUTS-1:0] held_grant_q;
  logic     [FLIP_RUN_W-1:0] flip_run_q;
  logic                      maint_turn;
  logic                      flip_taken;
  logic                      maint_taken;
  // verilator lint_off UNUSEDSIGNAL
  // the one-hot grant selects the offer
  logic     [   INDEX_W-1:0] grant_index;
  logic                      grant_valid;
  // verilator lint_on UNUSEDSIGNAL
  line_op_t [    INPUTS-1:0] offer;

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
  // takes to accept it. once FLIP_RUN flip operations have been taken since the last
  // maintenance operation, the next turn is maintenance's, so that flips back to back do not
  // stop a command. an offer stays until the bank takes it
  assign flip_request = request & ~MAINT_INPUT;
  assign maint_request = request & MAINT_INPUT & {INPUTS{bank.maint_room}};
  assign maint_turn = flip_run_q == FLIP_RUN_W'(FLIP_RUN) && maint_request != '0;
  assign candidates    = held_q ? (held_grant_q & request)
                       : (flip_request != '0 && !maint_turn) ? flip_request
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
    if (!rst_n) begin
      held_grant_q <= '0;
    end else begin
      held_grant_q <= grant;
    end
  end

  // every flip taken since the last maintenance operation counts, because each can stand ahead
  // of the next one: taken while it waits here, while the one before sits in the bank's input
  // registers with the room down, held past the room's return, or taken before the sequencer
  // offers again. the count stops at FLIP_RUN, because flips still pass while the room stays
  // down
  assign flip_taken  = bank.valid && bank.ready && (grant & ~MAINT_INPUT) != '0;
  assign maint_taken = bank.valid && bank.ready && (grant & MAINT_INPUT) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_run_q <= '0;
    end else if (maint_taken) begin
      flip_run_q <= '0;
    end else if (flip_taken && flip_run_q != FLIP_RUN_W'(FLIP_RUN)) begin
      flip_run_q <= flip_run_q + 1'b1;
    end
  end

  always_comb begin
    bank.op = '0;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      if (grant[i]) bank.op = offer[i];
    end
  end

  assign bank.valid = grant != '0;

endmodule
