module sea_host_agent_syn
  import sea_pkg::*;
#(
    parameter  int unsigned BANKS           = 4,
    parameter  bit          DEVICE_MEM      = 1'b0,
    localparam int unsigned REQ_OPCODE_W    = $bits(d2h_req_op_e),
    localparam int unsigned SNPRSP_OPCODE_W = $bits(d2h_snprsp_op_e),
    localparam int unsigned DATA_KIND_W     = $bits(d2h_data_kind_e),
    localparam int unsigned DRSP_OPCODE_W   = $bits(d2h_rsp_op_e),
    localparam int unsigned RSP_OPCODE_W    = $bits(h2d_rsp_op_e),
    localparam int unsigned SNP_OPCODE_W    = $bits(h2d_snp_op_e)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic sweep_done,
    output logic link_up,

    // banks, link requests
    input  logic       [BANKS-1:0] lreq_valid,
    input  bank_lreq_t [BANKS-1:0] lreq,
    output logic       [BANKS-1:0] lreq_ready,

    // banks, link responses and fill data
    output logic      [BANKS-1:0]             lrsp_valid,
    output h2d_rsp_t  [BANKS-1:0]             lrsp,
    output logic      [BANKS-1:0]             lrsp_data_valid,
    output link_tag_t [BANKS-1:0]             lrsp_data_tag,
    output logic      [BANKS-1:0]             lrsp_data_beat,
    output logic      [BANKS-1:0]             lrsp_data_poison,
    output logic      [BANKS-1:0][BEAT_W-1:0] lrsp_data,

    // banks, snoops and their answers
    output logic         [BANKS-1:0] snp_valid,
    output h2d_snp_t     [BANKS-1:0] snp,
    input  logic         [BANKS-1:0] snp_ready,
    input  logic         [BANKS-1:0] snprsp_valid,
    input  bank_snprsp_t [BANKS-1:0] snprsp,
    output logic         [BANKS-1:0] snprsp_ready,

    // banks, snoop and writeback data
    input  logic      [BANKS-1:0] snp_data_valid,
    input  d2h_data_t [BANKS-1:0] snp_data,
    output logic      [BANKS-1:0] snp_data_ready,
    input  logic      [BANKS-1:0] wb_data_valid,
    input  d2h_data_t [BANKS-1:0] wb_data,
    output logic      [BANKS-1:0] wb_data_ready,

    output logic        err_valid,
    output err_report_t err,

    // link, device to host requests
    output logic                    d2h_req_valid,
    output logic [REQ_OPCODE_W-1:0] d2h_req_opcode,
    output logic [  LINK_TAG_W-1:0] d2h_req_tag,
    output logic [ LINE_ADDR_W-1:0] d2h_req_line,
    input  logic                    d2h_req_credit,

    // link, device to host snoop responses
    output logic                       d2h_snprsp_valid,
    output logic [SNPRSP_OPCODE_W-1:0] d2h_snprsp_opcode,
    output logic [       SNP_ID_W-1:0] d2h_snprsp_id,
    input  logic                       d2h_snprsp_credit,

    // link, device to host data
    output logic                   d2h_data_valid,
    output logic [DATA_KIND_W-1:0] d2h_data_kind,
    output logic [ LINK_TAG_W-1:0] d2h_data_tag,
    output logic                   d2h_data_beat,
    output logic                   d2h_data_poison,
    output logic [     BEAT_W-1:0] d2h_data_data,
    input  logic                   d2h_data_credit,

    // link, device to host responses, d build
    output logic                     d2h_rsp_valid,
    output logic [DRSP_OPCODE_W-1:0] d2h_rsp_opcode,
    output logic [   HOST_TAG_W-1:0] d2h_rsp_tag,
    input  logic                     d2h_rsp_credit,

    // link, host to device responses
    input  logic                    h2d_rsp_valid,
    input  logic [RSP_OPCODE_W-1:0] h2d_rsp_opcode,
    input  logic                    h2d_rsp_with_data,
    input  logic [  LINK_TAG_W-1:0] h2d_rsp_tag,
    output logic                    h2d_rsp_credit,

    // link, host to device snoops
    input  logic                    h2d_snp_valid,
    input  logic [SNP_OPCODE_W-1:0] h2d_snp_opcode,
    input  logic [    SNP_ID_W-1:0] h2d_snp_id,
    input  logic                    h2d_snp_grant_pending,
    input  logic [  LINK_TAG_W-1:0] h2d_snp_grant_tag,
    input  logic [ LINE_ADDR_W-1:0] h2d_snp_line,
    output logic                    h2d_snp_credit,

    // link, host to device data
    input  logic                  h2d_data_valid,
    input  logic                  h2d_data_kind,
    input  logic [LINK_TAG_W-1:0] h2d_data_tag,
    input  logic                  h2d_data_beat,
    input  logic                  h2d_data_poison,
    input  logic [  BEAT_W/8-1:0] h2d_data_mask,
    input  logic [    BEAT_W-1:0] h2d_data_data,
    output logic                  h2d_data_credit,

    // link, host to device requests, d build
    input  logic                   h2d_req_valid,
    input  logic                   h2d_req_opcode,
    input  logic [ HOST_TAG_W-1:0] h2d_req_tag,
    input  logic [LINE_ADDR_W-1:0] h2d_req_line,
    output logic                   h2d_req_credit,

    // device memory path, d build
    output logic                        dev_req_valid,
    output h2d_req_t                    dev_req,
    input  logic                        dev_req_free,
    output logic                        dev_wdata_valid,
    output logic      [ HOST_TAG_W-1:0] dev_wdata_tag,
    output logic                        dev_wdata_beat,
    output logic                        dev_wdata_poison,
    output logic      [   BEAT_W/8-1:0] dev_wdata_mask,
    output logic      [     BEAT_W-1:0] dev_wdata,
    input  logic                        dev_rsp_valid,
    output logic                        dev_rsp_ready,
    input  d2h_rsp_t                    dev_rsp,
    input  logic                        dev_rdata_valid,
    output logic                        dev_rdata_ready,
    input  d2h_data_t                   dev_rdata,
    input  logic                        dev_acquire_valid,
    output logic                        dev_acquire_ready,
    input  logic      [LINE_ADDR_W-1:0] dev_acquire_line,
    output logic                        dev_bias_grant
);

  logic rst_n_delayed;
  logic rst_n_sync;

  sea_lreq_if lreq_bus[BANKS] ();
  sea_lrsp_if lrsp_bus[BANKS] ();
  sea_snp_if snp_bus[BANKS] ();
  sea_ldata_if snp_data_bus[BANKS] ();
  sea_ldata_if wb_data_bus[BANKS] ();
  sea_err_if errors ();
  sea_hostmem_if host_mem ();

  // reset as the top level synchronizes it
  sea_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_delayed)
  );

  assign rst_n_sync = rst_n & rst_n_delayed;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign lreq_bus[b].valid     = lreq_valid[b];
    assign lreq_bus[b].req       = lreq[b];
    assign lreq_ready[b]         = lreq_bus[b].ready;

    assign lrsp_valid[b]         = lrsp_bus[b].rsp_valid;
    assign lrsp[b]               = lrsp_bus[b].rsp;
    assign lrsp_data_valid[b]    = lrsp_bus[b].data_valid;
    assign lrsp_data_tag[b]      = lrsp_bus[b].data_tag;
    assign lrsp_data_beat[b]     = lrsp_bus[b].data_beat;
    assign lrsp_data_poison[b]   = lrsp_bus[b].data_poison;
    assign lrsp_data[b]          = lrsp_bus[b].data;

    assign snp_valid[b]          = snp_bus[b].snp_valid;
    assign snp[b]                = snp_bus[b].snp;
    assign snp_bus[b].snp_ready  = snp_ready[b];
    assign snp_bus[b].rsp_valid  = snprsp_valid[b];
    assign snp_bus[b].rsp        = snprsp[b];
    assign snprsp_ready[b]       = snp_bus[b].rsp_ready;

    assign snp_data_bus[b].valid = snp_data_valid[b];
    assign snp_data_bus[b].beat  = snp_data[b];
    assign snp_data_ready[b]     = snp_data_bus[b].ready;
    assign wb_data_bus[b].valid  = wb_data_valid[b];
    assign wb_data_bus[b].beat   = wb_data[b];
    assign wb_data_ready[b]      = wb_data_bus[b].ready;
  end

  assign err_valid              = errors.valid;
  assign err                    = errors.err;

  assign dev_req_valid          = host_mem.req_valid;
  assign dev_req                = host_mem.req;
  assign host_mem.req_free      = dev_req_free;
  assign dev_wdata_valid        = host_mem.wdata_valid;
  assign dev_wdata_tag          = host_mem.wdata_tag;
  assign dev_wdata_beat         = host_mem.wdata_beat;
  assign dev_wdata_poison       = host_mem.wdata_poison;
  assign dev_wdata_mask         = host_mem.wdata_mask;
  assign dev_wdata              = host_mem.wdata;
  assign host_mem.rsp_valid     = dev_rsp_valid;
  assign dev_rsp_ready          = host_mem.rsp_ready;
  assign host_mem.rsp           = dev_rsp;
  assign host_mem.rdata_valid   = dev_rdata_valid;
  assign dev_rdata_ready        = host_mem.rdata_ready;
  assign host_mem.rdata         = dev_rdata;
  assign host_mem.acquire_valid = dev_acquire_valid;
  assign dev_acquire_ready      = host_mem.acquire_ready;
  assign host_mem.acquire_line  = dev_acquire_line;
  assign dev_bias_grant         = host_mem.bias_grant;

  sea_host_agent #(
      .BANKS     (BANKS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_host_agent (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .sweep_done           (sweep_done),
      .link_up              (link_up),
      .lreq                 (lreq_bus),
      .lrsp                 (lrsp_bus),
      .snp                  (snp_bus),
      .snp_data             (snp_data_bus),
      .wb_data              (wb_data_bus),
      .err                  (errors),
      .dev                  (host_mem),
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

endmodule
