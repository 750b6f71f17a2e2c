// registers and a prefetch unit: fields in, counter increments and latency out
interface sea_pf_ctrl_if;
  import sea_pf_pkg::*;

  pf_ctrl_t                  fields;
  pf_count_t                 count;
  logic      [LATENCY_W-1:0] latency;

  modport regs(output fields, input count, input latency);
  modport unit(input fields, output count, output latency);
  modport mon(input fields, input count, input latency);
endinterface
