module sea_maint_arb_checker
  import sea_pkg::*;
#(
    parameter int unsigned INPUTS   = 3,
    parameter int unsigned FLIP_RUN = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic     [INPUTS-1:0] request,
    input logic     [INPUTS-1:0] grant,
    input logic                  held,
    input logic     [INPUTS-1:0] seq_ready,
    input line_op_t [INPUTS-1:0] offer,
    input logic                  bank_valid,
    input logic                  bank_ready,
    input line_op_t              bank_op,
    input logic                  maint_room
);

  localparam logic [INPUTS-1:0] MAINT_INPUT = INPUTS'(1) << OP_SRC_MAINT;

  localparam int unsigned PASSED_W = $clog2(FLIP_RUN + 1);

  logic                maint_offer;
  logic                flip_take;
  logic                maint_take;
  logic [PASSED_W-1:0] passed_q;

  // flips taken since the last maintenance take
  assign maint_offer = (request & MAINT_INPUT) != '0 && maint_room;
  assign flip_take   = bank_valid && bank_ready && (grant & ~MAINT_INPUT) != '0;
  assign maint_take  = bank_valid && bank_ready && (grant & MAINT_INPUT) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (maint_take) begin
      passed_q <= '0;
    end else if (flip_take && passed_q != PASSED_W'(FLIP_RUN)) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  // flip operations go ahead of maintenance, except a maintenance offer already made or one
  // that FLIP_RUN flips have passed
  a_flip_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (request & ~MAINT_INPUT) != '0 && !held && passed_q < PASSED_W'(FLIP_RUN)
      |-> (grant & MAINT_INPUT) == '0);

  // a maintenance offer with room is offered to the bank once FLIP_RUN flips have passed it,
  // so it waits for at most FLIP_RUN flip operations
  a_maint_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_offer && !held && passed_q == PASSED_W'(FLIP_RUN) |-> (grant & MAINT_INPUT) != '0);

  // maintenance is offered only while the bank has room for it, and the room stays
  a_maint_room :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & MAINT_INPUT) != '0 |-> maint_room);

  // every offer, at the sequencers and at the bank, is held until taken
  sea_handshake_checker #(
      .T(line_op_t)
  ) u_bank_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (bank_valid),
      .ready  (bank_ready),
      .payload(bank_op)
  );

  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    sea_handshake_checker #(
        .T(line_op_t)
    ) u_seq_handshake (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (request[i]),
        .ready  (seq_ready[i]),
        .payload(offer[i])
    );
  end

endmodule
