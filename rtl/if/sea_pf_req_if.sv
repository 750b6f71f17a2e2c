interface sea_pf_req_if;
  import sea_pf_pkg::*;

  logic    valid;
  logic    ready;
  pf_req_t req;

  modport src(output valid, output req, input ready);
  modport dst(input valid, input req, output ready);
  modport mon(input valid, input req, input ready);
endinterface
