// bank to host agent, one link request with its line for writebacks
interface sea_lreq_if;
  import sea_pkg::*;

  logic       valid;
  logic       ready;
  bank_lreq_t req;

  modport bank(output valid, output req, input ready);
  modport agent(input valid, input req, output ready);
  modport mon(input valid, input req, input ready);
endinterface
