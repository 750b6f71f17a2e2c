// sized for the largest corner, so one virtual interface type serves every corner
interface sea_pf_stride_tb_if;
  import sea_pkg::*;
  import sea_pf_pkg::*;

  localparam int unsigned BANKS = MAX_BANKS;
  localparam int unsigned ENGINES = MAX_STRIDE_ENGINES;

  logic                            clk;
  logic                            rst_n;
  logic          [      BANKS-1:0] train_valid;
  train_t                          train           [  BANKS];
  logic          [      BANKS-1:0] issued;
  logic          [      BANKS-1:0] hidden_valid;
  logic          [    CYCLE_W-1:0] hidden_cycles   [  BANKS];
  logic          [      BANKS-1:0] latency_valid;
  logic          [  LATENCY_W-1:0] latency_cycles  [  BANKS];
  logic          [      BANKS-1:0] pf_valid;
  logic          [      BANKS-1:0] pf_ready;
  pf_req_t                         pf_req          [  BANKS];
  logic                            use_valid;
  logic          [STREAM_ID_W-1:0] use_stream;
  logic          [LINE_ADDR_W-1:0] use_line;
  pf_ctrl_t                        ctrl;
  pf_count_t                       count;
  logic          [  LATENCY_W-1:0] latency;
  engine_state_e                   engine_state    [ENGINES];
  logic          [STREAM_ID_W-1:0] engine_stream   [ENGINES];
  logic          [   STRIDE_W-1:0] engine_stride   [ENGINES];
  logic          [LINE_ADDR_W-1:0] engine_predicted[ENGINES];
  logic          [TIMESTAMP_W-1:0] timestamp;
endinterface
