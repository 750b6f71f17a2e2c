module sea_host_agent_formal
  import sea_pkg::*;
#(
    parameter  int unsigned BANKS           = 1,
    parameter  bit          DEVICE_MEM      = 1'b1,
    localparam int unsigned REQ_OPCODE_W    = $bits(d2h_req_op_e),
    localparam int unsigned SNPRSP_OPCODE_W = $bits(d2h_snprsp_op_e),
    localparam int unsigned DATA_KIND_W     = $bits(d2h_data_kind_e),
    localparam int unsigned DRSP_OPCODE_W   = $bits(d2h_rsp_op_e),
    localparam int unsigned RSP_OPCODE_W    = $bits(h2d_rsp_op_e),
    localparam int unsigned SNP_OPCODE_W    = $bits(h2d_snp_op_e)
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_done,

    // banks and the device memory unit
    input logic         [      BANKS-1:0] lreq_valid,
    input bank_lreq_t                     lreq_req         [BANKS],
    input logic         [      BANKS-1:0] snp_ready,
    input logic         [      BANKS-1:0] answer_valid,
    input bank_snprsp_t                   answer           [BANKS],
    input logic         [      BANKS-1:0] snoop_beat_valid,
    input d2h_data_t                      snoop_beat       [BANKS],
    input logic         [      BANKS-1:0] wb_beat_valid,
    input d2h_data_t                      wb_beat          [BANKS],
    input logic                           dev_req_free,
    input logic                           dev_rsp_valid,
    input d2h_rsp_t                       dev_rsp,
    input logic                           dev_rdata_valid,
    input d2h_data_t                      dev_rdata,
    input logic                           dev_acquire_valid,
    input logic         [LINE_ADDR_W-1:0] dev_acquire_line,

    input logic d2h_req_credit,
    input logic d2h_snprsp_credit,
    input logic d2h_data_credit,
    input logic d2h_rsp_credit,

    input logic                    h2d_rsp_valid,
    input logic [RSP_OPCODE_W-1:0] h2d_rsp_opcode,
    input logic                    h2d_rsp_with_data,
    input logic [  LINK_TAG_W-1:0] h2d_rsp_tag,

    input logic                    h2d_snp_valid,
    input logic [SNP_OPCODE_W-1:0] h2d_snp_opcode,
    input logic [    SNP_ID_W-1:0] h2d_snp_id,
    input logic                    h2d_snp_grant_pending,
    input logic [  LINK_TAG_W-1:0] h2d_snp_grant_tag,
    input logic [ LINE_ADDR_W-1:0] h2d_snp_line,

    input logic                  h2d_data_valid,
    input logic                  h2d_data_kind,
    input logic [LINK_TAG_W-1:0] h2d_data_tag,
    input logic                  h2d_data_beat,
    input logic                  h2d_data_poison,
    input logic [  BEAT_W/8-1:0] h2d_data_mask,
    input logic [    BEAT_W-1:0] h2d_data_data,

    input logic                   h2d_req_valid,
    input logic                   h2d_req_opcode,
    input logic [ HOST_TAG_W-1:0] h2d_req_tag,
    input logic [LINE_ADDR_W-1:0] h2d_req_line
);

  logic                       link_up;
  logic                       d2h_req_valid;
  logic [   REQ_OPCODE_W-1:0] d2h_req_opcode;
  logic [     LINK_TAG_W-1:0] d2h_req_tag;
  logic [    LINE_ADDR_W-1:0] d2h_req_line;
  logic                       d2h_snprsp_valid;
  logic [SNPRSP_OPCODE_W-1:0] d2h_snprsp_opcode;
  logic [       SNP_ID_W-1:0] d2h_snprsp_id;
  logic                       d2h_data_valid;
  logic [    DATA_KIND_W-1:0] d2h_data_kind;
  logic [     LINK_TAG_W-1:0] d2h_data_tag;
  logic                       d2h_data_beat;
  logic                       d2h_data_poison;
  logic [         BEAT_W-1:0] d2h_data_data;
  logic                       d2h_rsp_valid;
  logic [  DRSP_OPCODE_W-1:0] d2h_rsp_opcode;
  logic [     HOST_TAG_W-1:0] d2h_rsp_tag;
  logic                       h2d_rsp_credit;
  logic                       h2d_snp_credit;
  logic                       h2d_data_credit;
  logic                       h2d_req_credit;
  logic                       reset_seen = 1'b0;

  sea_lreq_if lreq[BANKS] ();
  sea_lrsp_if lrsp[BANKS] ();
  sea_snp_if snp[BANKS] ();
  sea_ldata_if snp_data[BANKS] ();
  sea_ldata_if wb_data[BANKS] ();
  sea_err_if err ();
  sea_hostmem_if dev ();

  for (genvar b = 0; b < BANKS; b++) begin : g_drive
    assign lreq[b].valid     = lreq_valid[b];
    assign lreq[b].req       = lreq_req[b];
    assign snp[b].snp_ready  = snp_ready[b];
    assign snp[b].rsp_valid  = answer_valid[b];
    assign snp[b].rsp        = answer[b];
    assign snp_data[b].valid = snoop_beat_valid[b];
    assign snp_data[b].beat  = snoop_beat[b];
    assign wb_data[b].valid  = wb_beat_valid[b];
    assign wb_data[b].beat   = wb_beat[b];
  end

  assign dev.req_free      = dev_req_free;
  assign dev.rsp_valid     = dev_rsp_valid;
  assign dev.rsp           = dev_rsp;
  assign dev.rdata_valid   = dev_rdata_valid;
  assign dev.rdata         = dev_rdata;
  assign dev.acquire_valid = dev_acquire_valid;
  assign dev.acquire_line  = dev_acquire_line;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  starts_in_reset :
  assume property (@(posedge clk) reset_seen || !rst_n);

  // a bank never asks for LinkReset, only the agent sends it
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    bank_asks_no_reset :
    assume property (@(posedge clk) !lreq_valid[b] || lreq_req[b].op != DREQ_LINK_RESET);
  end

  sea_host_agent #(
      .BANKS     (BANKS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_agent (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sweep_done           (sweep_done),
      .link_up              (link_up),
      .lreq                 (lreq),
      .lrsp                 (lrsp),
      .snp                  (snp),
      .snp_data             (snp_data),
      .wb_data              (wb_data),
      .err                  (err),
      .dev                  (dev),
      .d2h_req_valid        (d2h_req_valid),
      .d2h_req_opcode       (d2h_req_opcode),
      .d2h_req_tag          (d2h_req_tag),
      .d2h_req_line         (d2h_req_line),
      .d2h_req_credit       (d2h_req_credit),
      .d2h_snprsp_valid     (d2h_snprsp_valid),
      .d2h_snprsp_opcode    (d2h_snprsp_opcode),
      .d2h_snprsp_id        (d2h_snprsp_id),
      .d2h_snprsp_credit    (d2h_snprsp_credit),
      .d2h_data_valid       (d2h_data_valid),
      .d2h_data_kind        (d2h_data_kind),
      .d2h_data_tag         (d2h_data_tag),
      .d2h_data_beat        (d2h_data_beat),
      .d2h_data_poison      (d2h_data_poison),
      .d2h_data_data        (d2h_data_data),
      .d2h_data_credit      (d2h_data_credit),
      .d2h_rsp_valid        (d2h_rsp_valid),
      .d2h_rsp_opcode       (d2h_rsp_opcode),
      .d2h_rsp_tag          (d2h_rsp_tag),
      .d2h_rsp_credit       (d2h_rsp_credit),
      .h2d_rsp_valid        (h2d_rsp_valid),
      .h2d_rsp_opcode       (h2d_rsp_opcode),
      .h2d_rsp_with_data    (h2d_rsp_with_data),
      .h2d_rsp_tag          (h2d_rsp_tag),
      .h2d_rsp_credit       (h2d_rsp_credit),
      .h2d_snp_valid        (h2d_snp_valid),
      .h2d_snp_opcode       (h2d_snp_opcode),
      .h2d_snp_id           (h2d_snp_id),
      .h2d_snp_grant_pending(h2d_snp_grant_pending),
      .h2d_snp_grant_tag    (h2d_snp_grant_tag),
      .h2d_snp_line         (h2d_snp_line),
      .h2d_snp_credit       (h2d_snp_credit),
      .h2d_data_valid       (h2d_data_valid),
      .h2d_data_kind        (h2d_data_kind),
      .h2d_data_tag         (h2d_data_tag),
      .h2d_data_beat        (h2d_data_beat),
      .h2d_data_poison      (h2d_data_poison),
      .h2d_data_mask        (h2d_data_mask),
      .h2d_data_data        (h2d_data_data),
      .h2d_data_credit      (h2d_data_credit),
      .h2d_req_valid        (h2d_req_valid),
      .h2d_req_opcode       (h2d_req_opcode),
      .h2d_req_tag          (h2d_req_tag),
      .h2d_req_line         (h2d_req_line),
      .h2d_req_credit       (h2d_req_credit)
  );

  bind sea_host_agent sea_host_agent_formal_checker #(
      .DEVICE_MEM   (DEVICE_MEM),
      .ASSUME_INPUTS(1'b1)
  ) u_formal_checker (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_up          (link_up),
      .d2h_req_valid    (d2h_req_valid),
      .d2h_req_opcode   (d2h_req_op_e'(d2h_req_opcode)),
      .d2h_req_credit   (d2h_req_credit),
      .d2h_snprsp_valid (d2h_snprsp_valid),
      .d2h_snprsp_credit(d2h_snprsp_credit),
      .d2h_data_valid   (d2h_data_valid),
      .d2h_data_credit  (d2h_data_credit),
      .d2h_rsp_valid    (d2h_rsp_valid),
      .d2h_rsp_credit   (d2h_rsp_credit),
      .h2d_rsp_credit   (h2d_rsp_credit),
      .h2d_snp_credit   (h2d_snp_credit),
      .h2d_data_credit  (h2d_data_credit),
      .h2d_req_credit   (h2d_req_credit),
      .req_credits      (req_credits),
      .snprsp_credits   (snprsp_credits),
      .data_credits     (data_credits),
      .rsp_credits      (rsp_credits)
  );

endmodule
