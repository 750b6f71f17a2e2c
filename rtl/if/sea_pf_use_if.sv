// first uses and late merges of walker prefetches, forwarded by the stride unit
interface sea_pf_use_if;
  import sea_pkg::*;

  logic                   valid;
  logic [STREAM_ID_W-1:0] stream;
  logic [LINE_ADDR_W-1:0] line;

  modport src(output valid, output stream, output line);
  modport dst(input valid, input stream, input line);
  modport mon(input valid, input stream, input line);
endinterface
