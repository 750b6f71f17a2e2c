module sea_host_agent
  import sea_pkg::*;
#(
    parameter  int unsigned BANKS           = 4,
    parameter  bit          DEVICE_MEM      = 1'b0,
    localparam int unsigned REQ_OPCODE_W    = $bits(d2h_req_op_e),
    localparam int unsigned SNPRSP_OPCODE_W = $bits(d2h_snprsp_op_e),
    localparam int unsigned DATA_KIND_W     = $bits(d2h_data_kind_e),
    localparam int unsigned RSP_OPCODE_W    = $bits(h2d_rsp_op_e),
    localparam int unsigned SNP_OPCODE_W    = $bits(h2d_snp_op_e)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic sweep_done,
    output logic link_up,

    // banks
    sea_lreq_if.agent lreq[BANKS],
    sea_lrsp_if.agent lrsp[BANKS],
    sea_snp_if.agent  snp [BANKS],
    sea_err_if.src    err,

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
    // the mask only qualifies host writes, a d build message
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  BEAT_W/8-1:0] h2d_data_mask,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [    BEAT_W-1:0] h2d_data_data,
    output logic                  h2d_data_credit
);

  localparam int unsigned REQ_CNT_W = $clog2(D2H_REQ_CREDITS + 1);
  localparam int unsigned SRSP_CNT_W = $clog2(D2H_SNPRSP_CREDITS + 1);
  localparam int unsigned DATA_CNT_W = $clog2(D2H_DATA_CREDITS + 1);
  localparam int unsigned HELD_W = $clog2(H2D_SNP_CREDITS + 1);
  localparam int unsigned LINE_CNT_W = 2;

  if (DEVICE_MEM) begin : g_no_device_memory
    $error("sea_host_agent: host requests and device responses of the d build are not built");
  end

  logic                                       send_reset;
  logic                                       awaiting_ack;
  logic                                       reset_ack;
  logic                                       link_established;

  // banks, flattened
  logic         [      BANKS-1:0]             lreq_valid;
  logic         [      BANKS-1:0]             lreq_ready;
  bank_lreq_t                                 lreq_req               [BANKS];
  logic         [      BANKS-1:0]             answer_valid;
  logic         [      BANKS-1:0]             answer_ready;
  bank_snprsp_t                               answer                 [BANKS];
  logic         [      BANKS-1:0]             snoop_valid;
  logic         [      BANKS-1:0]             snoop_ready;
  h2d_snp_t                                   snoop                  [BANKS];
  logic         [      BANKS-1:0]             bank_rsp_valid;
  h2d_rsp_t                                   bank_rsp;
  logic         [      BANKS-1:0]             bank_data_valid;
  link_tag_t                                  bank_data_tag;
  logic                                       bank_data_beat;
  logic                                       bank_data_poison;
  logic         [     BEAT_W-1:0]             bank_data;

  logic                                       answer_header_done;
  logic                                       answer_data_done;

  // internal state watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic         [  REQ_CNT_W-1:0]             req_credits;
  logic         [ SRSP_CNT_W-1:0]             snprsp_credits;
  logic         [ DATA_CNT_W-1:0]             data_credits;
  logic         [ DATA_CNT_W-1:0]             data_reserved;
  logic         [ LINE_CNT_W-1:0]             snoop_lines_queued;
  logic         [ LINE_CNT_W-1:0]             writeback_lines_queued;
  logic                                       line_open;
  logic         [     HELD_W-1:0]             snoops_held;
  logic         [      BANKS-1:0]             snoop_queue_ready;
  logic         [      BANKS-1:0][HELD_W-1:0] snoop_queue_count;
  // verilator lint_on UNUSEDSIGNAL

  logic                                       rsp_error;
  logic         [ BANK_IDX_W-1:0]             rsp_error_bank;
  logic                                       data_error;
  logic         [ BANK_IDX_W-1:0]             data_error_bank;
  logic                                       snoop_error;
  logic         [LINE_ADDR_W-1:0]             snoop_error_line;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign lreq_valid[b]       = lreq[b].valid;
    assign lreq_req[b]         = lreq[b].req;
    assign lreq[b].ready       = lreq_ready[b];

    assign lrsp[b].rsp_valid   = bank_rsp_valid[b];
    assign lrsp[b].rsp         = bank_rsp;
    assign lrsp[b].data_valid  = bank_data_valid[b];
    assign lrsp[b].data_tag    = bank_data_tag;
    assign lrsp[b].data_beat   = bank_data_beat;
    assign lrsp[b].data_poison = bank_data_poison;
    assign lrsp[b].data        = bank_data;

    assign snp[b].snp_valid    = snoop_valid[b];
    assign snp[b].snp          = snoop[b];
    assign snoop_ready[b]      = snp[b].snp_ready;
    assign answer_valid[b]     = snp[b].rsp_valid;
    assign answer[b]           = snp[b].rsp;
    assign snp[b].rsp_ready    = answer_ready[b];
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
      .BANKS(BANKS)
  ) u_egress (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .link_up               (link_up),
      .send_reset            (send_reset),
      .lreq_valid            (lreq_valid),
      .lreq_ready            (lreq_ready),
      .lreq                  (lreq_req),
      .answer_valid          (answer_valid),
      .answer_ready          (answer_ready),
      .answer                (answer),
      .d2h_req_valid         (d2h_req_valid),
      .d2h_req_opcode        (d2h_req_opcode),
      .d2h_req_tag           (d2h_req_tag),
      .d2h_req_line          (d2h_req_line),
      .d2h_req_credit        (d2h_req_credit),
      .d2h_snprsp_valid      (d2h_snprsp_valid),
      .d2h_snprsp_opcode     (d2h_snprsp_opcode),
      .d2h_snprsp_id         (d2h_snprsp_id),
      .d2h_snprsp_credit     (d2h_snprsp_credit),
      .d2h_data_valid        (d2h_data_valid),
      .d2h_data_kind         (d2h_data_kind),
      .d2h_data_tag          (d2h_data_tag),
      .d2h_data_beat         (d2h_data_beat),
      .d2h_data_poison       (d2h_data_poison),
      .d2h_data_data         (d2h_data_data),
      .d2h_data_credit       (d2h_data_credit),
      .answer_header_done    (answer_header_done),
      .answer_data_done      (answer_data_done),
      .req_credits           (req_credits),
      .snprsp_credits        (snprsp_credits),
      .data_credits          (data_credits),
      .data_reserved         (data_reserved),
      .snoop_lines_queued    (snoop_lines_queued),
      .writeback_lines_queued(writeback_lines_queued),
      .line_open             (line_open)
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
      .h2d_data_data    (h2d_data_data),
      .h2d_data_credit  (h2d_data_credit),
      .bank_rsp_valid   (bank_rsp_valid),
      .bank_rsp         (bank_rsp),
      .bank_data_valid  (bank_data_valid),
      .bank_data_tag    (bank_data_tag),
      .bank_data_beat   (bank_data_beat),
      .bank_data_poison (bank_data_poison),
      .bank_data        (bank_data),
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
      .answer_header_done   (answer_header_done),
      .answer_data_done     (answer_data_done),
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
      .rsp_error       (rsp_error),
      .rsp_error_bank  (rsp_error_bank),
      .data_error      (data_error),
      .data_error_bank (data_error_bank),
      .snoop_error     (snoop_error),
      .snoop_error_line(snoop_error_line),
      .err_valid       (err.valid),
      .err             (err.err)
  );

endmodule
