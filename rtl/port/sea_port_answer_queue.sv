module sea_port_answer_queue
  import sea_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      first_valid,
    input  bank_rsp_t first,
    input  logic      second_valid,
    output logic      second_ready,
    input  bank_rsp_t second,

    output logic      out_valid,
    output bank_rsp_t out
);

  bank_rsp_t held;
  logic      held_valid;
  logic      leave;
  logic      push;

  // a first-lane beat passes straight through, ahead of a waiting second-lane beat, which
  // leaves in the next cycle without one. The crossbar keeps the two beats of a read on the
  // first lane and puts only single or last beats on the second, so no beat overtakes an
  // earlier beat of its own line.
  assign second_ready = !held_valid;
  assign out_valid = first_valid || held_valid;
  assign out = first_valid ? first : held;

  assign leave = !first_valid && held_valid;
  assign push = second_valid && second_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (push) begin
      held_valid <= 1'b1;
    end else if (leave) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (push) held <= second;
  end

endmodule
