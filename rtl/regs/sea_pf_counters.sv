module sea_pf_counters #(
    parameter  int unsigned BANKS     = 1,
    localparam int unsigned LATENCY_W = 16,
    localparam int unsigned COUNT_W   = 32
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [  BANKS-1:0]                issued,
    input  logic [  BANKS-1:0]                used,
    input  logic [  BANKS-1:0]                late,
    input  logic [  BANKS-1:0]                unused,
    input  logic [  BANKS-1:0]                demand_miss,
    input  logic [  BANKS+1:0][          3:0] dropped,
    input  logic [  BANKS-1:0][LATENCY_W-1:0] hidden,
    input  logic                              clear,
    output logic [COUNT_W-1:0]                count_issued,
    output logic [COUNT_W-1:0]                count_used,
    output logic [COUNT_W-1:0]                count_late,
    output logic [COUNT_W-1:0]                count_unused,
    output logic [COUNT_W-1:0]                count_demand_miss,
    output logic [COUNT_W-1:0]                count_hidden,
    output logic [COUNT_W-1:0]                count_dropped
);

  localparam int unsigned DROP_SOURCES = BANKS + 2;
  localparam int unsigned INCR_W = $clog2(DROP_SOURCES + 1);
  localparam int unsigned HIDDEN_SUM_W = LATENCY_W + INCR_W;
  localparam int unsigned DROP_SUM_W = $clog2(DROP_SOURCES * 15 + 1);

  logic [      INCR_W-1:0] issued_sum;
  logic [      INCR_W-1:0] used_sum;
  logic [      INCR_W-1:0] late_sum;
  logic [      INCR_W-1:0] unused_sum;
  logic [      INCR_W-1:0] demand_miss_sum;
  logic [  DROP_SUM_W-1:0] dropped_sum;
  logic [HIDDEN_SUM_W-1:0] hidden_sum;

  logic [      INCR_W-1:0] issued_incr;
  logic [      INCR_W-1:0] used_incr;
  logic [      INCR_W-1:0] late_incr;
  logic [      INCR_W-1:0] unused_incr;
  logic [      INCR_W-1:0] demand_miss_incr;
  logic [  DROP_SUM_W-1:0] dropped_incr;
  logic [HIDDEN_SUM_W-1:0] hidden_incr;

  // per-cycle sums over the banks and, for drops, the prefetch units
  always_comb begin
    issued_sum      = '0;
    used_sum        = '0;
    late_sum        = '0;
    unused_sum      = '0;
    demand_miss_sum = '0;
    dropped_sum     = '0;
    hidden_sum      = '0;
    for (int b = 0; b < BANKS; b++) begin
      issued_sum      = issued_sum + INCR_W'(issued[b]);
      used_sum        = used_sum + INCR_W'(used[b]);
      late_sum        = late_sum + INCR_W'(late[b]);
      unused_sum      = unused_sum + INCR_W'(unused[b]);
      demand_miss_sum = demand_miss_sum + INCR_W'(demand_miss[b]);
      hidden_sum      = hidden_sum + HIDDEN_SUM_W'(hidden[b]);
    end
    for (int s = 0; s < DROP_SOURCES; s++) begin
      dropped_sum = dropped_sum + DROP_SUM_W'(dropped[s]);
    end
  end

  // sums are data, the counts below hold zero through reset
  always_ff @(posedge clk) begin
    issued_incr      <= issued_sum;
    used_incr        <= used_sum;
    late_incr        <= late_sum;
    unused_incr      <= unused_sum;
    demand_miss_incr <= demand_miss_sum;
    dropped_incr     <= dropped_sum;
    hidden_incr      <= hidden_sum;
  end

  // wrapping counts
  // a clear also drops the sums still in the pipeline register
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count_issued      <= '0;
      count_used        <= '0;
      count_late        <= '0;
      count_unused      <= '0;
      count_demand_miss <= '0;
      count_hidden      <= '0;
      count_dropped     <= '0;
    end else begin
      count_issued      <= count_issued + COUNT_W'(issued_incr);
      count_used        <= count_used + COUNT_W'(used_incr);
      count_late        <= count_late + COUNT_W'(late_incr);
      count_unused      <= count_unused + COUNT_W'(unused_incr);
      count_demand_miss <= count_demand_miss + COUNT_W'(demand_miss_incr);
      count_hidden      <= count_hidden + COUNT_W'(hidden_incr);
      count_dropped     <= count_dropped + COUNT_W'(dropped_incr);
    end
  end

endmodule
