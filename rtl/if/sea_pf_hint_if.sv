// a port's walker hint: the raw descriptor beat and the stream id
interface sea_pf_hint_if;
  import sea_pkg::*;
  import sea_pf_pkg::*;

  logic                   valid;
  logic                   ready;
  logic [     HINT_W-1:0] descriptor;
  logic [STREAM_ID_W-1:0] stream;

  modport src(output valid, output descriptor, output stream, input ready);
  modport dst(input valid, input descriptor, input stream, output ready);
  modport mon(input valid, input descriptor, input stream, input ready);
endinterface
