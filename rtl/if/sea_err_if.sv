interface sea_err_if;
  import sea_pkg::*;

  logic        valid;
  err_report_t err;
  // a report was dropped for want of room
  logic        lost;

  modport src(output valid, output err, output lost);
  modport dst(input valid, input err, input lost);
endinterface
