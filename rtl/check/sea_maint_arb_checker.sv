module sea_maint_arb_checker
  import sea_pkg::*;
#(
    parameter int unsigned INPUTS = 3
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

  // flip operations go ahead of maintenance, except a maintenance offer already made
  a_flip_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (request & ~MAINT_INPUT) != '0 && !held |-> (grant & MAINT_INPUT) == '0);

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
