// registers and a prefetch unit: fields in, counter increments and latency out
interface sea_pf_ctrl_if;
  import sea_pf_pkg::*;

  pf_ctrl_t             ctrl;
  pf_count_t            count;
  logic [LATENCY_W-1:0] latency;

  modport regs(output ctrl, input count, input latency);
  modport unit(input ctrl, output count, output latency);
  modport mon(input ctrl, input count, input latency);
endinterface
