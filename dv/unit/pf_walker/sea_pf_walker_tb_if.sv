// sized for the largest corner, so one virtual interface type serves every corner
interface sea_pf_walker_tb_if;
  import sea_pkg::*;
  import sea_pf_pkg::*;

  logic                        clk;
  logic                        rst_n;
  logic      [  MAX_PORTS-1:0] hint_valid;
  logic      [  MAX_PORTS-1:0] hint_ready;
  logic      [     HINT_W-1:0] hint_descriptor[MAX_PORTS];
  logic      [STREAM_ID_W-1:0] hint_stream    [MAX_PORTS];
  logic      [  MAX_BANKS-1:0] probe_valid;
  logic      [  MAX_BANKS-1:0] probe_ready;
  probe_t                      probe          [MAX_BANKS];
  logic      [  MAX_BANKS-1:0] answer_valid;
  logic      [  MAX_BANKS-1:0] answer_ready;
  answer_t                     answer         [MAX_BANKS];
  logic      [  MAX_BANKS-1:0] pf_valid;
  logic      [  MAX_BANKS-1:0] pf_ready;
  pf_req_t                     pf_req         [MAX_BANKS];
  logic                        use_valid;
  logic      [STREAM_ID_W-1:0] use_stream;
  logic      [LINE_ADDR_W-1:0] use_line;
  pf_ctrl_t                    ctrl;
  pf_count_t                   count;
endinterface
