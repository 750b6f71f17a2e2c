// host agent to bank snoops, and the bank's answers
interface sea_snp_if;
  import sea_pkg::*;

  logic         snp_valid;
  logic         snp_ready;
  h2d_snp_t     snp;

  logic         rsp_valid;
  logic         rsp_ready;
  bank_snprsp_t rsp;

  modport agent(
      output snp_valid,
      output snp,
      input snp_ready,
      input rsp_valid,
      input rsp,
      output rsp_ready
  );
  modport bank(
      input snp_valid,
      input snp,
      output snp_ready,
      output rsp_valid,
      output rsp,
      input rsp_ready
  );
  modport mon(
      input snp_valid,
      input snp,
      input snp_ready,
      input rsp_valid,
      input rsp,
      input rsp_ready
  );
endinterface
