module sea_pf_train_front
  import sea_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter  int unsigned BANKS   = 4,
    localparam int unsigned COUNT_W = $clog2(TRAIN_QUEUE_DEPTH + 1)
) (
    input  logic                               clk,
    input  logic                               rst_n,
           sea_train_if.pf                     train      [BANKS],
           sea_pf_use_if.src                   use_out,
    output logic                               taken_valid,
    output train_t                             taken,
    output logic             [TIMESTAMP_W-1:0] timestamp,
    output pf_count_t                          count,
    output logic             [  LATENCY_W-1:0] latency
);

  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned SUM_W = $clog2(BANKS + 1);

  logic   [        BANKS-1:0]              push;
  logic   [        BANKS-1:0]              push_ready;
  train_t                                  push_data           [BANKS];
  logic   [        BANKS-1:0]              head_valid;
  train_t                                  head                [BANKS];
  logic   [        BANKS-1:0][COUNT_W-1:0] queue_count;
  logic   [        BANKS-1:0]              grant;
  logic   [       BANK_W-1:0]              grant_index;
  logic                                    grant_valid;

  logic   [        BANKS-1:0]              issued_in;
  logic   [        BANKS-1:0]              used_in;
  logic   [        BANKS-1:0]              late_in;
  logic   [        BANKS-1:0]              unused_in;
  logic   [        BANKS-1:0]              miss_in;
  logic   [        BANKS-1:0]              drop_in;
  logic   [        BANKS-1:0]              latency_in;
  logic   [      CYCLE_W-1:0]              hidden_in           [BANKS];
  logic   [    LATENCY_W-1:0]              latency_sample_in   [BANKS];

  logic   [        SUM_W-1:0]              issued_sum;
  logic   [        SUM_W-1:0]              used_sum;
  logic   [        SUM_W-1:0]              late_sum;
  logic   [        SUM_W-1:0]              unused_sum;
  logic   [        SUM_W-1:0]              miss_sum;
  logic   [        SUM_W-1:0]              drop_sum;
  logic   [HIDDEN_INCR_W-1:0]              hidden_sum;

  logic   [        BANKS-1:0]              latency_grant;
  logic   [       BANK_W-1:0]              latency_index;
  logic                                    latency_grant_valid;
  logic                                    sample_valid;
  logic   [    LATENCY_W-1:0]              sample;
  logic                                    average_valid;
  logic   [    LATENCY_W+2:0]              average;

  // per-bank event queues
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign push[b] = train[b].valid;
    assign push_data[b] = train[b].train;
    assign issued_in[b] = train[b].issued;
    assign used_in[b] = train[b].valid && (train[b].train.kind == TRAIN_USE);
    assign late_in[b] = train[b].valid && (train[b].train.kind == TRAIN_MERGE);
    assign unused_in[b] = train[b].valid && (train[b].train.kind == TRAIN_UNUSED);
    assign miss_in[b] = train[b].valid && (train[b].train.kind == TRAIN_MISS);
    assign drop_in[b] = train[b].valid && !push_ready[b];
    assign hidden_in[b] = train[b].hidden_valid ? train[b].hidden_cycles : '0;
    assign latency_in[b] = train[b].latency_valid;
    assign latency_sample_in[b] = train[b].latency_cycles;

    sea_fifo #(
        .T    (train_t),
        .DEPTH(TRAIN_QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (push[b]),
        .in_ready (push_ready[b]),
        .in_data  (push_data[b]),
        .out_valid(head_valid[b]),
        .out_ready(grant[b]),
        .out_data (head[b]),
        .count    (queue_count[b])
    );
  end

  // one event a cycle, round robin over the banks
  sea_rr_arb #(
      .N(BANKS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (head_valid),
      .advance    (grant_valid),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
      taken       <= '0;
      timestamp   <= '0;
    end else begin
      taken_valid <= grant_valid;
      if (grant_valid) begin
        taken     <= head[grant_index];
        timestamp <= timestamp + 1'b1;
      end
    end
  end

  // walker prefetch uses go to the walkers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      use_out.valid  <= 1'b0;
      use_out.stream <= '0;
      use_out.line   <= '0;
    end else begin
      use_out.valid <= grant_valid && (head[grant_index].source == PF_SRC_WALKER)
          && (head[grant_index].kind inside {TRAIN_USE, TRAIN_MERGE});
      use_out.stream <= head[grant_index].stream;
      use_out.line <= head[grant_index].line;
    end
  end

  // counter increments, summed over the banks
  always_comb begin
    issued_sum = '0;
    used_sum   = '0;
    late_sum   = '0;
    unused_sum = '0;
    miss_sum   = '0;
    drop_sum   = '0;
    hidden_sum = '0;
    for (int b = 0; b < BANKS; b++) begin
      issued_sum = issued_sum + SUM_W'(issued_in[b]);
      used_sum   = used_sum + SUM_W'(used_in[b]);
      late_sum   = late_sum + SUM_W'(late_in[b]);
      unused_sum = unused_sum + SUM_W'(unused_in[b]);
      miss_sum   = miss_sum + SUM_W'(miss_in[b]);
      drop_sum   = drop_sum + SUM_W'(drop_in[b]);
      hidden_sum = hidden_sum + HIDDEN_INCR_W'(hidden_in[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count.issued      <= COUNT_INCR_W'(issued_sum);
      count.used        <= COUNT_INCR_W'(used_sum);
      count.late        <= COUNT_INCR_W'(late_sum);
      count.unused      <= COUNT_INCR_W'(unused_sum);
      count.demand_miss <= COUNT_INCR_W'(miss_sum);
      count.dropped     <= COUNT_INCR_W'(drop_sum);
      count.hidden      <= hidden_sum;
    end
  end

  // one latency sample a cycle, others in that cycle skipped
  sea_rr_arb #(
      .N(BANKS)
  ) u_latency_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (latency_in),
      .advance    (latency_grant_valid),
      .grant      (latency_grant),
      .grant_index(latency_index),
      .grant_valid(latency_grant_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_valid <= 1'b0;
      sample       <= '0;
    end else begin
      sample_valid <= latency_grant_valid;
      sample       <= latency_sample_in[latency_index];
    end
  end

  // average of eight, held with three fraction bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      average_valid <= 1'b0;
      average       <= '0;
    end else if (sample_valid) begin
      average_valid <= 1'b1;
      if (!average_valid) begin
        average <= {sample, 3'b000};
      end else begin
        average <= average + (LATENCY_W + 3)'(sample) - (LATENCY_W + 3)'(average[LATENCY_W+2:3]);
      end
    end
  end

  assign latency = average[LATENCY_W+2:3];

endmodule
