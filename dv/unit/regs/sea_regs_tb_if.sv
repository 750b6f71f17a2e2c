interface sea_regs_tb_if (
    input logic clk
);
  import sea_pkg::*;

  localparam int unsigned SOURCES = MAX_BANKS + 2;
  localparam int unsigned LATENCY_W = 16;

  logic                                        rst_n;
  logic                                        sweep_done;
  logic                                        link_up;

  // bank control stand-ins
  logic         [MAX_BANKS-1:0]                err_valid;
  err_report_t                                 err;
  bank_events_t [MAX_BANKS-1:0]                events;

  // injection stand-in: array writes in, applied injections out
  logic         [MAX_BANKS-1:0]                inj_write;
  logic         [          7:0]                inj_count [MAX_BANKS];
  logic         [ WORD_IDX_W-1:0]               inj_word  [MAX_BANKS];

  // flip unit stand-in
  logic                                        flip_busy;
  logic                                        flip_done;
  logic                                        flip_start;
  logic                                        flip_target;
  logic         [   PAGE_W-1:0]                flip_page;
  logic         [   ADDR_W-4:0]                flip_bias_base;
  logic                                        flip_config_write;

  // prefetch stand-in
  logic                                        pf_stride_enable;
  logic                                        pf_walk_enable;
  logic         [          7:0]                pf_reserve;
  logic         [          7:0]                pf_walk_timeout;
  logic         [          5:0]                pf_distance_max;
  logic         [          7:0]                pf_affinity;
  logic         [LATENCY_W-1:0]                pf_latency;
  logic         [  SOURCES-1:0]                pf_issued;
  logic         [  SOURCES-1:0]                pf_used;
  logic         [  SOURCES-1:0]                pf_late;
  logic         [  SOURCES-1:0]                pf_unused;
  logic         [  SOURCES-1:0]                pf_demand_miss;
  logic         [  SOURCES-1:0]                pf_dropped;
  logic         [  SOURCES-1:0][LATENCY_W-1:0] pf_hidden;

endinterface
