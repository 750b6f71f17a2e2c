module sea_port_bankq
  import sea_pkg::*;
#(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned BURST_W = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic                         push_valid,
    output logic                         push_ready,
    input  req_op_e                      push_op,
    input  logic    [   LINE_ADDR_W-1:0] push_line,
    input  logic    [         TXN_W-1:0] push_txn,
    input  logic    [   STREAM_ID_W-1:0] push_stream,
    input  logic    [BEATS_PER_LINE-1:0] push_halves,
    input  logic    [       BURST_W-1:0] push_burst,

    // youngest store to the line that may still take more bytes, and the burst that last
    // wrote into it
    input  logic [LINE_ADDR_W-1:0] query_line,
    input  logic                   exclude_valid,
    input  logic [      TXN_W-1:0] exclude_txn,
    input  logic                   claim_valid,
    input  logic [      TXN_W-1:0] claim_txn,
    // the next store up for a claim while the claim register is free: the head, or the entry
    // behind an offered head
    input  logic                   guard_valid,
    input  logic                   guard_behind_head,
    output logic                   merge_hit,
    output logic [      TXN_W-1:0] merge_txn,
    output logic [    BURST_W-1:0] merge_burst,
    input  logic                   merge,

    output logic                         out_valid,
    input  logic                         pop,
    output req_op_e                      out_op,
    output logic    [   LINE_ADDR_W-1:0] out_line,
    output logic    [         TXN_W-1:0] out_txn,
    output logic    [   STREAM_ID_W-1:0] out_stream,
    output logic    [BEATS_PER_LINE-1:0] out_halves,

    // the entry skip places behind the head, for the store read-ahead
    input  logic    [      1:0] skip,
    output logic                ahead_valid,
    output req_op_e             ahead_op,
    output logic    [TXN_W-1:0] ahead_txn
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic    [DEPTH-1:0]                     valid;
  logic    [DEPTH-1:0]                     mergeable;
  req_op_e [DEPTH-1:0]                     entry_op;
  logic    [DEPTH-1:0][   LINE_ADDR_W-1:0] entry_line;
  logic    [DEPTH-1:0][         TXN_W-1:0] entry_txn;
  logic    [DEPTH-1:0][   STREAM_ID_W-1:0] entry_stream;
  logic    [DEPTH-1:0][BEATS_PER_LINE-1:0] entry_halves;
  logic    [DEPTH-1:0][       BURST_W-1:0] entry_burst;
  logic    [PTR_W-1:0]                     head;
  logic    [PTR_W-1:0]                     next;
  logic    [PTR_W-1:0]                     ahead;
  logic    [PTR_W+1:0]                     ahead_sum;
  logic    [PTR_W-1:0]                     tail;
  logic                                    push;
  logic                                    take;
  logic    [DEPTH-1:0]                     match;

  assign push_ready = !valid[tail];
  assign push = push_valid && push_ready;
  assign out_valid = valid[head];
  assign take = pop && out_valid;

  assign out_op = entry_op[head];
  assign out_line = entry_line[head];
  assign out_txn = entry_txn[head];
  assign out_stream = entry_stream[head];
  assign out_halves = entry_halves[head];

  assign next = (head == LAST) ? '0 : head + 1'b1;
  assign ahead_sum = (PTR_W + 2)'(head) + (PTR_W + 2)'(skip);
  assign ahead = (ahead_sum >= (PTR_W + 2)'(DEPTH)) ? PTR_W'(ahead_sum - (PTR_W + 2)'(DEPTH))
                                                    : PTR_W'(ahead_sum);
  assign ahead_valid = (32'(skip) < DEPTH) && valid[ahead];
  assign ahead_op = entry_op[ahead];
  assign ahead_txn = entry_txn[ahead];

  // a store or atomic pushed for the queried line closes the store it did not merge into, so
  // at most one entry a line merges; a load closes every store in the queue, which spares a
  // second line compare. The offered store, the claimed one and the next one up for a claim
  // take no merge, and a store pushed past them closes them as well.
  always_comb begin
    merge_hit   = 1'b0;
    merge_txn   = '0;
    merge_burst = '0;
    for (int i = 0; i < DEPTH; i++) begin
      match[i] = valid[i] && mergeable[i] && entry_line[i] == query_line
              && !(exclude_valid && entry_txn[i] == exclude_txn)
              && !(claim_valid && entry_txn[i] == claim_txn)
              && !(guard_valid && PTR_W'(i) == (guard_behind_head ? next : head));
      merge_hit |= match[i];
      merge_txn |= match[i] ? entry_txn[i] : '0;
      merge_burst |= match[i] ? entry_burst[i] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid     <= '0;
      mergeable <= '0;
      head      <= '0;
      tail      <= '0;
    end else begin
      if (take) begin
        valid[head]     <= 1'b0;
        mergeable[head] <= 1'b0;
        head            <= next;
      end
      if (push) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (push_op == REQ_LOAD || entry_line[i] == query_line) begin
            mergeable[i] <= 1'b0;
          end
        end
        valid[tail]     <= 1'b1;
        mergeable[tail] <= (push_op == REQ_STORE);
        tail            <= (tail == LAST) ? '0 : tail + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_op[tail]     <= push_op;
      entry_line[tail]   <= push_line;
      entry_txn[tail]    <= push_txn;
      entry_stream[tail] <= push_stream;
      entry_halves[tail] <= push_halves;
      entry_burst[tail]  <= push_burst;
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (merge && match[i]) begin
        entry_burst[i] <= push_burst;
      end
    end
  end

endmodule
