module sea_bank_merge_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned INPUTS = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [ INPUTS-1:0] in_valid,
    input  T     [ INPUTS-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output T                   out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  T                 storage[DEPTH];
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic             pop;

  function automatic logic [PTR_W-1:0] wrap(input int unsigned value);
    return PTR_W'(value % DEPTH);
  endfunction

  assign out_valid = count != '0;
  assign out_data  = storage[head_q];
  assign pop       = out_valid && out_ready;

  // inputs enter in index order in one cycle; callers keep room for all of them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count  <= '0;
    end else begin
      int unsigned pushed;
      pushed = 0;
      for (int unsigned i = 0; i < INPUTS; i++) pushed += int'(in_valid[i]);
      tail_q <= wrap(int'(tail_q) + pushed);
      if (pop) head_q <= wrap(int'(head_q) + 1);
      count <= count + COUNT_W'(pushed) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    int unsigned slot;
    slot = int'(tail_q);
    for (int unsigned i = 0; i < INPUTS; i++) begin
      if (in_valid[i]) begin
        storage[wrap(slot)] <= in_data[i];
        slot++;
      end
    end
  end

endmodule
