interface sea_err_if;
  import sea_pkg::*;

  logic        valid;
  err_report_t err;

  modport src(output valid, output err);
  modport dst(input valid, input err);
endinterface
