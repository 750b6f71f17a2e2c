interface sea_link_tb_if (
  input logic clk,
  input logic rst_n
);
  import sea_pkg::*;

  // device to host requests
  logic                   d2h_req_valid;
  logic [            3:0] d2h_req_opcode;
  logic [ LINK_TAG_W-1:0] d2h_req_tag;
  logic [LINE_ADDR_W-1:0] d2h_req_line;
  logic                   d2h_req_credit;

  // device to host snoop responses
  logic                   d2h_snprsp_valid;
  logic [            1:0] d2h_snprsp_opcode;
  logic [   SNP_ID_W-1:0] d2h_snprsp_id;
  logic                   d2h_snprsp_credit;

  // device to host data
  logic                   d2h_data_valid;
  logic [            1:0] d2h_data_kind;
  logic [ LINK_TAG_W-1:0] d2h_data_tag;
  logic                   d2h_data_beat;
  logic                   d2h_data_poison;
  logic [     BEAT_W-1:0] d2h_data_data;
  logic                   d2h_data_credit;

  // device to host responses, d build
  logic                   d2h_rsp_valid;
  logic [            1:0] d2h_rsp_opcode;
  logic [ HOST_TAG_W-1:0] d2h_rsp_tag;
  logic                   d2h_rsp_credit;

  // host to device responses
  logic                   h2d_rsp_valid;
  logic [            3:0] h2d_rsp_opcode;
  logic                   h2d_rsp_with_data;
  logic [ LINK_TAG_W-1:0] h2d_rsp_tag;
  logic                   h2d_rsp_credit;

  // host to device snoops
  logic                   h2d_snp_valid;
  logic [            1:0] h2d_snp_opcode;
  logic [   SNP_ID_W-1:0] h2d_snp_id;
  logic                   h2d_snp_grant_pending;
  logic [ LINK_TAG_W-1:0] h2d_snp_grant_tag;
  logic [LINE_ADDR_W-1:0] h2d_snp_line;
  logic                   h2d_snp_credit;

  // host to device data
  logic                   h2d_data_valid;
  logic                   h2d_data_kind;
  logic [ LINK_TAG_W-1:0] h2d_data_tag;
  logic                   h2d_data_beat;
  logic                   h2d_data_poison;
  logic [   BEAT_W/8-1:0] h2d_data_mask;
  logic [     BEAT_W-1:0] h2d_data_data;
  logic                   h2d_data_credit;

  // host to device requests, d build
  logic                   h2d_req_valid;
  logic                   h2d_req_opcode;
  logic [ HOST_TAG_W-1:0] h2d_req_tag;
  logic [LINE_ADDR_W-1:0] h2d_req_line;
  logic                   h2d_req_credit;

endinterface
