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

  localparam int unsigned DEPTH = 2;

  bank_rsp_t [DEPTH-1:0] entry;
  logic      [      1:0] count;
  logic                  head;
  logic                  tail;
  logic                  waiting;
  logic                  store_first;
  logic                  store_second;

  // beats wait here only behind an earlier one, so a lone beat passes straight through
  assign waiting = count != 2'd0;
  assign second_ready = count != 2'd2;
  assign out_valid = waiting || first_valid;
  assign out = waiting ? entry[head] : first;

  assign store_first = first_valid && waiting;
  assign store_second = second_valid && second_ready;
  assign tail = head ^ count[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      head  <= 1'b0;
    end else begin
      count <= count + 2'(store_first) + 2'(store_second) - 2'(waiting);
      head  <= head ^ waiting;
    end
  end

  // the head slot is free again in the cycle it leaves, so a full queue writes into it
  always_ff @(posedge clk) begin
    if (store_first) entry[tail] <= first;
    if (store_second) entry[tail^store_first] <= second;
  end

endmodule
