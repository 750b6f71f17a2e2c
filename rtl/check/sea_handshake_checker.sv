module sea_handshake_checker #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input T     payload
);

  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid);

  payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload));

endmodule
