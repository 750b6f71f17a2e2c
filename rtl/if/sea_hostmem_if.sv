// host agent and device memory unit (d build): host requests to device memory, their
// write data, the device's answers and the bias handshake with the home
interface sea_hostmem_if;
  import sea_pkg::*;

  // h2d REQ, sunk every cycle into the device memory unit's host request queue
  logic                        req_valid;
  h2d_req_t                    req;
  // one pulse per freed host request entry, returned as an h2d REQ credit
  logic                        req_free;

  // h2d DATA of HostWr, sunk every cycle into the entry of its host tag
  logic                        wdata_valid;
  logic      [ HOST_TAG_W-1:0] wdata_tag;
  logic                        wdata_beat;
  logic                        wdata_poison;
  logic      [   BEAT_W/8-1:0] wdata_mask;
  logic      [     BEAT_W-1:0] wdata;

  // d2h RSP: HostRdData, HostWrAck, BiasGrantAck
  logic                        rsp_valid;
  logic                        rsp_ready;
  d2h_rsp_t                    rsp;

  // d2h DATA of HostRdData, kind DDATA_HOST_RD, host tag in the tag field
  logic                        rdata_valid;
  logic                        rdata_ready;
  d2h_data_t                   rdata;

  // d2h REQ BiasAcquire with the first line of the page, and the home's BiasGrant
  logic                        acquire_valid;
  logic                        acquire_ready;
  logic      [LINE_ADDR_W-1:0] acquire_line;
  logic                        bias_grant;

  modport agent(
      output req_valid,
      output req,
      input req_free,
      output wdata_valid,
      output wdata_tag,
      output wdata_beat,
      output wdata_poison,
      output wdata_mask,
      output wdata,
      input rsp_valid,
      output rsp_ready,
      input rsp,
      input rdata_valid,
      output rdata_ready,
      input rdata,
      input acquire_valid,
      output acquire_ready,
      input acquire_line,
      output bias_grant
  );
  modport dev(
      input req_valid,
      input req,
      output req_free,
      input wdata_valid,
      input wdata_tag,
      input wdata_beat,
      input wdata_poison,
      input wdata_mask,
      input wdata,
      output rsp_valid,
      input rsp_ready,
      output rsp,
      output rdata_valid,
      input rdata_ready,
      output rdata,
      output acquire_valid,
      input acquire_ready,
      output acquire_line,
      input bias_grant
  );
  modport mon(
      input req_valid,
      input req,
      input req_free,
      input wdata_valid,
      input wdata_tag,
      input wdata_beat,
      input wdata_poison,
      input wdata_mask,
      input wdata,
      input rsp_valid,
      input rsp_ready,
      input rsp,
      input rdata_valid,
      input rdata_ready,
      input rdata,
      input acquire_valid,
      input acquire_ready,
      input acquire_line,
      input bias_grant
  );
endinterface
