module sea_maint_checker
  import sea_pkg::*;
#(
    parameter int unsigned BANKS = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              start,
    input logic                              by_setway,
    input logic [     24:0]                  lines,
    input logic                              accept,
    input logic                              busy,
    input logic                              done,
    input logic                              refused,
    input logic [BANKS-1:0]                  slot_valid,
    input logic [BANKS-1:0]                  slot_taken,
    input logic [BANKS-1:0]                  done_pulse,
    input logic [BANKS-1:0][LINE_ADDR_W-1:0] slot_line
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned SUM_W = $clog2(BANKS + 1);

  logic [  SUM_W-1:0] taken_sum;
  logic [  SUM_W-1:0] done_sum;
  logic [COUNT_W-1:0] in_flight;
  logic [COUNT_W-1:0] issued;
  logic [COUNT_W-1:0] expected;

  always_comb begin
    taken_sum = '0;
    done_sum  = '0;
    for (int b = 0; b < BANKS; b++) begin
      taken_sum += SUM_W'(slot_taken[b]);
      done_sum += SUM_W'(done_pulse[b]);
    end
  end

  // own count of operations issued by the running command and still in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
      issued    <= '0;
      expected  <= '0;
    end else begin
      in_flight <= in_flight + COUNT_W'(taken_sum) - COUNT_W'(done_sum);
      if (accept) begin
        issued   <= '0;
        expected <= by_setway ? COUNT_W'(1) : COUNT_W'(lines);
      end else begin
        issued <= issued + COUNT_W'(taken_sum);
      end
    end
  end

  // one command at a time
  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !busy);
  a_accept_busy :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> busy);
  a_start_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> busy && !done || refused);
  a_busy_refused :
  assert property (@(posedge clk) disable iff (!rst_n) start && busy |=> refused);
  a_refused_start :
  assert property (@(posedge clk) disable iff (!rst_n) refused |-> $past(start && !accept));

  // issued at least done, and never more than the command holds
  a_done_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_W'(done_sum) <= in_flight + COUNT_W'(taken_sum));
  a_issued_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> issued <= expected);
  a_offer_busy :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid != '0 |-> busy);

  // completion only after every line is issued and done
  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> !busy && issued == expected && in_flight == '0 && slot_valid == '0);
  a_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(busy));

  // offers held until taken, and each bank's done pulses owed by operations it took
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [COUNT_W-1:0] bank_open;

    always_ff @(posedge clk) begin
      if (!rst_n) bank_open <= '0;
      else bank_open <= bank_open + COUNT_W'(slot_taken[b]) - COUNT_W'(done_pulse[b]);
    end

    a_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_valid[b] && !slot_taken[b] |=> slot_valid[b] && $stable(
        slot_line[b]
    ));
    a_bank_done_owed :
    assert property (@(posedge clk) disable iff (!rst_n) done_pulse[b] |-> bank_open != '0);
  end

endmodule
