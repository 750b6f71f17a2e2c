module sea_host_agent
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

    // banks
    sea_lreq_if.agent  lreq    [BANKS],
    sea_lrsp_if.agent  lrsp    [BANKS],
    sea_snp_if.agent   snp     [BANKS],
    sea_ldata_if.agent snp_data[BANKS],
    sea_ldata_if.agent wb_data [BANKS],
    sea_err_if.src     err,

    // device memory unit, d build
    sea_hostmem_if.agent dev,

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
    output logic                   h2d_req_credit
);

  localparam int unsigned REQ_CNT_W = $clog2(D2H_REQ_CREDITS + 1);
  localparam int unsigned SRSP_CNT_W = $clog2(D2H_SNPRSP_CREDITS + 1);
  localparam int unsigned DATA_CNT_W = $clog2(D2H_DATA_CREDITS + 1);
  localparam int unsigned RSP_CNT_W = $clog2(D2H_RSP_CREDITS + 1);
  localparam int unsigned HELD_W = $clog2(H2D_SNP_CREDITS + 1);

  logic                                       send_reset;
  logic                                       awaiting_ack;
  logic                                       reset_ack;
  logic                                       link_established;

  // banks, flattened
  logic         [      BANKS-1:0]             lreq_valid;
  logic         [      BANKS-1:0]             lreq_ready;
  bank_lreq_t                                 lreq_req             [BANKS];
  logic         [      BANKS-1:0]             answer_valid;
  logic         [      BANKS-1:0]             answer_ready;
  bank_snprsp_t                               answer               [BANKS];
  logic         [      BANKS-1:0]             snoop_valid;
  logic         [      BANKS-1:0]             snoop_ready;
  h2d_snp_t                                   snoop                [BANKS];
  logic         [      BANKS-1:0]             bank_rsp_valid;
  h2d_rsp_t                                   bank_rsp;
  logic         [      BANKS-1:0]             bank_data_valid;
  link_tag_t                                  bank_data_tag;
  logic                                       bank_data_beat;
  logic                                       bank_data_poison;
  logic         [     BEAT_W-1:0]             bank_data;
  logic         [      BANKS-1:0]             snoop_beat_valid;
  logic         [      BANKS-1:0]             snoop_beat_ready;
  d2h_data_t                                  snoop_beat           [BANKS];
  logic         [      BANKS-1:0]             writeback_beat_valid;
  logic         [      BANKS-1:0]             writeback_beat_ready;
  d2h_data_t                                  writeback_beat       [BANKS];

  // device memory unit
  logic                                       host_req_valid;
  h2d_req_t                                   host_req;
  logic                                       host_req_free;
  logic                                       host_data_valid;
  logic         [   BEAT_W/8-1:0]             host_data_mask;
  logic                                       bias_grant;
  logic                                       acquire_valid;
  logic                                       acquire_ready;
  logic         [LINE_ADDR_W-1:0]             acquire_line;
  logic                                       host_rsp_valid;
  logic                                       host_rsp_ready;
  d2h_rsp_t                                   host_rsp;
  logic                                       host_read_valid;
  logic                                       host_read_ready;
  d2h_data_t                                  host_read_beat;

  logic                                       answer_sent;
  logic         [   SNP_ID_W-1:0]             answer_sent_id;
  logic                                       answer_sent_data;
  logic                                       snoop_last_sent;
  logic         [   SNP_ID_W-1:0]             snoop_last_id;

  // internal state watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic         [  REQ_CNT_W-1:0]             req_credits;
  logic         [ SRSP_CNT_W-1:0]             snprsp_credits;
  logic         [ DATA_CNT_W-1:0]             data_credits;
  logic         [  RSP_CNT_W-1:0]             rsp_credits;
  logic         [     HELD_W-1:0]             snoops_held;
  logic         [      BANKS-1:0]             snoop_queue_ready;
  logic         [      BANKS-1:0][HELD_W-1:0] snoop_queue_count;
  // verilator lint_on UNUSEDSIGNAL

  logic                                       rsp_error;
  logic                                       grant_unexpected;
  logic         [ BANK_IDX_W-1:0]             rsp_error_bank;
  logic                                       data_error;
  logic         [ BANK_IDX_W-1:0]             data_error_bank;
  logic                                       snoop_error;
  logic         [LINE_ADDR_W-1:0]             snoop_error_line;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign lreq_valid[b]           = lreq[b].valid;
    assign lreq_req[b]             = lreq[b].req;
    assign lreq[b].ready           = lreq_ready[b];

    assign lrsp[b].rsp_valid       = bank_rsp_valid[b];
    assign lrsp[b].rsp             = bank_rsp;
    assign lrsp[b].data_valid      = bank_data_valid[b];
    assign lrsp[b].data_tag        = bank_data_tag;
    assign lrsp[b].data_beat       = bank_data_beat;
    assign lrsp[b].data_poison     = bank_data_poison;
    assign lrsp[b].data            = bank_data;

    assign snp[b].snp_valid        = snoop_valid[b];
    assign snp[b].snp              = snoop[b];
    assign snoop_ready[b]          = snp[b].snp_ready;
    assign answer_valid[b]         = snp[b].rsp_valid;
    assign answer[b]               = snp[b].rsp;
    assign snp[b].rsp_ready        = answer_ready[b];

    assign snoop_beat_valid[b]     = snp_data[b].valid;
    assign snoop_beat[b]           = snp_data[b].beat;
    assign snp_data[b].ready       = snoop_beat_ready[b];

    assign writeback_beat_valid[b] = wb_data[b].valid;
    assign writeback_beat[b]       = wb_data[b].beat;
    assign wb_data[b].ready        = writeback_beat_ready[b];
  end

  // device memory unit, d build
  if (DEVICE_MEM) begin : g_device_memory
    assign dev.req_valid     = host_req_valid;
    assign dev.req           = host_req;
    assign host_req_free     = dev.req_free;
    assign dev.wdata_valid   = host_data_valid;
    assign dev.wdata_tag     = bank_data_tag[HOST_TAG_W-1:0];
    assign dev.wdata_beat    = bank_data_beat;
    assign dev.wdata_poison  = bank_data_poison;
    assign dev.wdata_mask    = host_data_mask;
    assign dev.wdata         = bank_data;
    assign host_rsp_valid    = dev.rsp_valid;
    assign host_rsp          = dev.rsp;
    assign dev.rsp_ready     = host_rsp_ready;
    assign host_read_valid   = dev.rdata_valid;
    assign host_read_beat    = dev.rdata;
    assign dev.rdata_ready   = host_read_ready;
    assign acquire_valid     = dev.acquire_valid;
    assign acquire_line      = dev.acquire_line;
    assign dev.acquire_ready = acquire_ready;

    // a BiasGrant with no BiasAcquire outstanding is dropped and logged
    localparam int unsigned ACQUIRES_W = 4;

    logic [ACQUIRES_W-1:0] acquires_q;
    logic                  acquire_sent;
    logic                  grant_taken;

    assign acquire_sent = acquire_valid && acquire_ready;
    assign grant_taken  = bias_grant && acquires_q != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) acquires_q <= '0;
      else if (acquire_sent && !grant_taken && acquires_q != '1) acquires_q <= acquires_q + 1'b1;
      else if (grant_taken && !acquire_sent) acquires_q <= acquires_q - 1'b1;
    end

    assign dev.bias_grant   = grant_taken;
    assign grant_unexpected = bias_grant && acquires_q == '0;
  end else begin : g_no_device_memory
    // the h build has no device memory unit
    // verilator lint_off UNUSEDSIGNAL
    logic unused_device;
    assign unused_device = ^{dev.req_free, dev.rsp_valid, dev.rsp, dev.rdata_valid, dev.rdata,
        dev.acquire_valid, dev.acquire_line, host_req_valid, host_req, host_data_valid,
        host_data_mask, bias_grant, acquire_ready, host_rsp_ready, host_read_ready};
    // verilator lint_on UNUSEDSIGNAL

    assign dev.req_valid = 1'b0;
    assign dev.req = '0;
    assign host_req_free = 1'b0;
    assign dev.wdata_valid = 1'b0;
    assign dev.wdata_tag = '0;
    assign dev.wdata_beat = 1'b0;
    assign dev.wdata_poison = 1'b0;
    assign dev.wdata_mask = '0;
    assign dev.wdata = '0;
    assign host_rsp_valid = 1'b0;
    assign host_rsp = '0;
    assign dev.rsp_ready = 1'b0;
    assign host_read_valid = 1'b0;
    assign host_read_beat = '0;
    assign dev.rdata_ready = 1'b0;
    assign acquire_valid = 1'b0;
    assign acquire_line = '0;
    assign dev.acquire_ready = 1'b0;
    assign dev.bias_grant = 1'b0;
    assign grant_unexpected = 1'b0;
  end

  sea_link_reset u_link_reset (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .reset_ack       (reset_ack),
      .send_reset      (send_reset),
      .awaiting_ack    (awaiting_ack),
      .link_established(link_established),
      .link_up         (link_up)
  );

  sea_host_egress #(
      .BANKS     (BANKS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_egress (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_up          (link_up),
      .send_reset       (send_reset),
      .lreq_valid       (lreq_valid),
      .lreq_ready       (lreq_ready),
      .lreq             (lreq_req),
      .acquire_valid    (acquire_valid),
      .acquire_ready    (acquire_ready),
      .acquire_line     (acquire_line),
      .answer_valid     (answer_valid),
      .answer_ready     (answer_ready),
      .answer           (answer),
      .host_rsp_valid   (host_rsp_valid),
      .host_rsp_ready   (host_rsp_ready),
      .host_rsp         (host_rsp),
      .d2h_req_valid    (d2h_req_valid),
      .d2h_req_opcode   (d2h_req_opcode),
      .d2h_req_tag      (d2h_req_tag),
      .d2h_req_line     (d2h_req_line),
      .d2h_req_credit   (d2h_req_credit),
      .d2h_snprsp_valid (d2h_snprsp_valid),
      .d2h_snprsp_opcode(d2h_snprsp_opcode),
      .d2h_snprsp_id    (d2h_snprsp_id),
      .d2h_snprsp_credit(d2h_snprsp_credit),
      .d2h_rsp_valid    (d2h_rsp_valid),
      .d2h_rsp_opcode   (d2h_rsp_opcode),
      .d2h_rsp_tag      (d2h_rsp_tag),
      .d2h_rsp_credit   (d2h_rsp_credit),
      .answer_sent      (answer_sent),
      .answer_sent_id   (answer_sent_id),
      .answer_sent_data (answer_sent_data),
      .req_credits      (req_credits),
      .snprsp_credits   (snprsp_credits),
      .rsp_credits      (rsp_credits)
  );

  sea_host_data_egress #(
      .BANKS     (BANKS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_data_egress (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_up        (link_up),
      .snoop_valid    (snoop_beat_valid),
      .snoop_ready    (snoop_beat_ready),
      .snoop_beat     (snoop_beat),
      .writeback_valid(writeback_beat_valid),
      .writeback_ready(writeback_beat_ready),
      .writeback_beat (writeback_beat),
      .host_valid     (host_read_valid),
      .host_ready     (host_read_ready),
      .host_beat      (host_read_beat),
      .d2h_data_valid (d2h_data_valid),
      .d2h_data_kind  (d2h_data_kind),
      .d2h_data_tag   (d2h_data_tag),
      .d2h_data_beat  (d2h_data_beat),
      .d2h_data_poison(d2h_data_poison),
      .d2h_data_data  (d2h_data_data),
      .d2h_data_credit(d2h_data_credit),
      .snoop_last_sent(snoop_last_sent),
      .snoop_last_id  (snoop_last_id),
      .data_credits   (data_credits)
  );

  sea_host_ingress #(
      .BANKS     (BANKS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_established (link_established),
      .awaiting_ack     (awaiting_ack),
      .ingress_open     (link_up),
      .reset_ack        (reset_ack),
      .acquire_sent     (acquire_valid && acquire_ready),
      .h2d_rsp_valid    (h2d_rsp_valid),
      .h2d_rsp_opcode   (h2d_rsp_opcode),
      .h2d_rsp_with_data(h2d_rsp_with_data),
      .h2d_rsp_tag      (h2d_rsp_tag),
      .h2d_rsp_credit   (h2d_rsp_credit),
      .h2d_data_valid   (h2d_data_valid),
      .h2d_data_kind    (h2d_data_kind),
      .h2d_data_tag     (h2d_data_tag),
      .h2d_data_beat    (h2d_data_beat),
      .h2d_data_poison  (h2d_data_poison),
      .h2d_data_mask    (h2d_data_mask),
      .h2d_data_data    (h2d_data_data),
      .h2d_data_credit  (h2d_data_credit),
      .h2d_req_valid    (h2d_req_valid),
      .h2d_req_opcode   (h2d_req_opcode),
      .h2d_req_tag      (h2d_req_tag),
      .h2d_req_line     (h2d_req_line),
      .h2d_req_credit   (h2d_req_credit),
      .bank_rsp_valid   (bank_rsp_valid),
      .bank_rsp         (bank_rsp),
      .bank_data_valid  (bank_data_valid),
      .bank_data_tag    (bank_data_tag),
      .bank_data_beat   (bank_data_beat),
      .bank_data_poison (bank_data_poison),
      .bank_data        (bank_data),
      .host_req_valid   (host_req_valid),
      .host_req         (host_req),
      .host_req_free    (host_req_free),
      .host_data_valid  (host_data_valid),
      .host_data_mask   (host_data_mask),
      .bias_grant       (bias_grant),
      .rsp_error        (rsp_error),
      .rsp_error_bank   (rsp_error_bank),
      .data_error       (data_error),
      .data_error_bank  (data_error_bank)
  );

  sea_snoop_buffer #(
      .BANKS(BANKS)
  ) u_snoop_buffer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ingress_open         (link_up),
      .h2d_snp_valid        (h2d_snp_valid),
      .h2d_snp_opcode       (h2d_snp_opcode),
      .h2d_snp_id           (h2d_snp_id),
      .h2d_snp_grant_pending(h2d_snp_grant_pending),
      .h2d_snp_grant_tag    (h2d_snp_grant_tag),
      .h2d_snp_line         (h2d_snp_line),
      .h2d_snp_credit       (h2d_snp_credit),
      .bank_snp_valid       (snoop_valid),
      .bank_snp_ready       (snoop_ready),
      .bank_snp             (snoop),
      .answer_sent          (answer_sent),
      .answer_sent_id       (answer_sent_id),
      .answer_sent_data     (answer_sent_data),
      .snoop_last_sent      (snoop_last_sent),
      .snoop_last_id        (snoop_last_id),
      .overrun_error        (snoop_error),
      .overrun_line         (snoop_error_line),
      .held                 (snoops_held),
      .queue_ready          (snoop_queue_ready),
      .queue_count          (snoop_queue_count)
  );

  sea_host_err_merge #(
      .BANKS(BANKS)
  ) u_err_merge (
      .clk             (clk),
      .rst_n           (rst_n),
      .rsp_error       (rsp_error || grant_unexpected),
      .rsp_error_bank  (rsp_error_bank),
      .data_error      (data_error),
      .data_error_bank (data_error_bank),
      .snoop_error     (snoop_error),
      .snoop_error_line(snoop_error_line),
      .err_valid       (err.valid),
      .err             (err.err),
      .err_lost        (err.lost)
  );

endmodule
