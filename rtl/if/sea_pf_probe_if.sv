interface sea_pf_probe_if;
  import sea_pf_pkg::*;

  logic   valid;
  logic   ready;
  probe_t probe;

  modport src(output valid, output probe, input ready);
  modport dst(input valid, input probe, output ready);
  modport mon(input valid, input probe, input ready);
endinterface
