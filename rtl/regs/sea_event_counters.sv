module sea_event_counters
  import sea_pkg::*;
#(
    parameter  int unsigned BANKS   = 4,
    localparam int unsigned COUNT_W = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  bank_events_t               events    [BANKS],
    input  logic                       clear,
    output logic         [COUNT_W-1:0] hits,
    output logic         [COUNT_W-1:0] misses,
    output logic         [COUNT_W-1:0] snoops,
    output logic         [COUNT_W-1:0] writebacks,
    output logic         [COUNT_W-1:0] retries
);

  localparam int unsigned INCR_W = $clog2(BANKS + 1);

  logic [INCR_W-1:0] hit_sum;
  logic [INCR_W-1:0] miss_sum;
  logic [INCR_W-1:0] snoop_sum;
  logic [INCR_W-1:0] writeback_sum;
  logic [INCR_W-1:0] retry_sum;

  logic [INCR_W-1:0] hit_incr;
  logic [INCR_W-1:0] miss_incr;
  logic [INCR_W-1:0] snoop_incr;
  logic [INCR_W-1:0] writeback_incr;
  logic [INCR_W-1:0] retry_incr;

  // per-cycle sums over the banks
  always_comb begin
    hit_sum       = '0;
    miss_sum      = '0;
    snoop_sum     = '0;
    writeback_sum = '0;
    retry_sum     = '0;
    for (int b = 0; b < BANKS; b++) begin
      hit_sum       = hit_sum + INCR_W'(events[b].hit);
      miss_sum      = miss_sum + INCR_W'(events[b].miss);
      snoop_sum     = snoop_sum + INCR_W'(events[b].snoop);
      writeback_sum = writeback_sum + INCR_W'(events[b].writeback);
      retry_sum     = retry_sum + INCR_W'(events[b].retry);
    end
  end

  // sums are data, the counts below hold zero through reset
  always_ff @(posedge clk) begin
    hit_incr       <= hit_sum;
    miss_incr      <= miss_sum;
    snoop_incr     <= snoop_sum;
    writeback_incr <= writeback_sum;
    retry_incr     <= retry_sum;
  end

  // wrapping counts
  // a clear also drops the sums still in the pipeline register
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hits       <= '0;
      misses     <= '0;
      snoops     <= '0;
      writebacks <= '0;
      retries    <= '0;
    end else begin
      hits       <= hits + COUNT_W'(hit_incr);
      misses     <= misses + COUNT_W'(miss_incr);
      snoops     <= snoops + COUNT_W'(snoop_incr);
      writebacks <= writebacks + COUNT_W'(writeback_incr);
      retries    <= retries + COUNT_W'(retry_incr);
    end
  end

endmodule
