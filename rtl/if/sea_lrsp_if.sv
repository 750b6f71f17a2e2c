// host agent to bank, responses and grant data beats; the bank sinks both every cycle
interface sea_lrsp_if;
  import sea_pkg::*;

  logic                   rsp_valid;
  h2d_rsp_t               rsp;

  logic                   data_valid;
  link_tag_t              data_tag;
  logic                   data_beat;
  logic                   data_poison;
  logic      [BEAT_W-1:0] data;

  modport agent(
      output rsp_valid,
      output rsp,
      output data_valid,
      output data_tag,
      output data_beat,
      output data_poison,
      output data
  );
  modport bank(
      input rsp_valid,
      input rsp,
      input data_valid,
      input data_tag,
      input data_beat,
      input data_poison,
      input data
  );
  modport mon(
      input rsp_valid,
      input rsp,
      input data_valid,
      input data_tag,
      input data_beat,
      input data_poison,
      input data
  );
endinterface
