module sea_host_egress
  import sea_pkg::*;
#(
    parameter  int unsigned BANKS           = 4,
    parameter  bit          DEVICE_MEM      = 1'b0,
    localparam int unsigned REQUESTERS      = BANKS + 1,
    localparam int unsigned ACQUIRE         = BANKS,
    localparam int unsigned REQ_CNT_W       = $clog2(D2H_REQ_CREDITS + 1),
    localparam int unsigned SRSP_CNT_W      = $clog2(D2H_SNPRSP_CREDITS + 1),
    localparam int unsigned RSP_CNT_W       = $clog2(D2H_RSP_CREDITS + 1),
    localparam int unsigned BANK_SEL_W      = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned REQUESTER_W     = $clog2(REQUESTERS),
    localparam int unsigned REQ_OPCODE_W    = $bits(d2h_req_op_e),
    localparam int unsigned SNPRSP_OPCODE_W = $bits(d2h_snprsp_op_e),
    localparam int unsigned RSP_OPCODE_W    = $bits(d2h_rsp_op_e)
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic send_reset,

    // bank link requests
    input  logic       [BANKS-1:0] lreq_valid,
    output logic       [BANKS-1:0] lreq_ready,
    input  bank_lreq_t             lreq      [BANKS],

    // BiasAcquire from the device memory unit, d build
    input  logic                   acquire_valid,
    output logic                   acquire_ready,
    input  logic [LINE_ADDR_W-1:0] acquire_line,

    // bank snoop answers
    input  logic         [BANKS-1:0] answer_valid,
    output logic         [BANKS-1:0] answer_ready,
    input  bank_snprsp_t             answer      [BANKS],

    // device responses to host requests, d build
    input  logic     host_rsp_valid,
    output logic     host_rsp_ready,
    input  d2h_rsp_t host_rsp,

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

    // link, device to host responses, d build
    output logic                    d2h_rsp_valid,
    output logic [RSP_OPCODE_W-1:0] d2h_rsp_opcode,
    output logic [  HOST_TAG_W-1:0] d2h_rsp_tag,
    input  logic                    d2h_rsp_credit,

    // snoop answer header taken this cycle
    output logic                answer_sent,
    output logic [SNP_ID_W-1:0] answer_sent_id,
    output logic                answer_sent_data,

    // credit state
    output logic [ REQ_CNT_W-1:0] req_credits,
    output logic [SRSP_CNT_W-1:0] snprsp_credits,
    output logic [ RSP_CNT_W-1:0] rsp_credits
);

  logic                           req_available;
  logic                           snprsp_available;

  logic         [ REQUESTERS-1:0] request_valid;
  logic         [ REQUESTERS-1:0] request_grant;
  // the one-hot grant drives the mux
  // verilator lint_off UNUSEDSIGNAL
  logic         [REQUESTER_W-1:0] request_index;
  // verilator lint_on UNUSEDSIGNAL
  logic                           request_any;
  logic                           request_accept;
  bank_lreq_t                     request_chosen;

  logic         [      BANKS-1:0] answer_grant;
  logic         [ BANK_SEL_W-1:0] answer_index;
  logic                           answer_any;
  logic                           answer_accept;
  bank_snprsp_t                   answer_chosen;

  // transmit credits, zero until the home returns them
  sea_credit_counter #(
      .MAX(D2H_REQ_CREDITS)
  ) u_req_credits (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (1'b0),
      .load_value('0),
      .spend     (request_accept),
      .give      (d2h_req_credit && link_up),
      .count     (req_credits),
      .available (req_available)
  );

  sea_credit_counter #(
      .MAX(D2H_SNPRSP_CREDITS)
  ) u_snprsp_credits (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (1'b0),
      .load_value('0),
      .spend     (answer_accept),
      .give      (d2h_snprsp_credit && link_up),
      .count     (snprsp_credits),
      .available (snprsp_available)
  );

  // requests, round robin over the banks and BiasAcquire
  assign request_valid = {DEVICE_MEM && acquire_valid, lreq_valid};

  sea_rr_arb #(
      .N(REQUESTERS)
  ) u_request_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request_valid),
      .advance    (request_accept),
      .grant      (request_grant),
      .grant_index(request_index),
      .grant_valid(request_any)
  );

  assign request_accept = link_up && request_any && req_available;
  assign lreq_ready     = request_accept ? request_grant[BANKS-1:0] : '0;
  assign acquire_ready  = request_accept && request_grant[ACQUIRE];

  always_comb begin
    if (request_grant[ACQUIRE]) begin
      request_chosen.op   = DREQ_BIAS_ACQ;
      request_chosen.tag  = '1;
      request_chosen.line = acquire_line;
    end else begin
      request_chosen = '0;
      for (int b = 0; b < BANKS; b++) begin
        request_chosen |= request_grant[b] ? lreq[b] : '0;
      end
    end
  end

  // snoop answers
  sea_rr_arb #(
      .N(BANKS)
  ) u_answer_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (answer_valid),
      .advance    (answer_accept),
      .grant      (answer_grant),
      .grant_index(answer_index),
      .grant_valid(answer_any)
  );

  assign answer_accept = link_up && answer_any && snprsp_available;
  assign answer_ready = answer_accept ? answer_grant : '0;
  assign answer_chosen = answer[answer_index];

  assign answer_sent = answer_accept;
  assign answer_sent_id = answer_chosen.id;
  assign answer_sent_data = (answer_chosen.op == SRSP_I_FWD_M) ||
      (answer_chosen.op == SRSP_S_FWD_M);

  // header registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2h_req_valid    <= 1'b0;
      d2h_snprsp_valid <= 1'b0;
    end else begin
      d2h_req_valid    <= send_reset || request_accept;
      d2h_snprsp_valid <= answer_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (send_reset) begin
      d2h_req_opcode <= DREQ_LINK_RESET;
      d2h_req_tag    <= '0;
      d2h_req_line   <= '0;
    end else if (request_accept) begin
      d2h_req_opcode <= request_chosen.op;
      d2h_req_tag    <= request_chosen.tag;
      d2h_req_line   <= request_chosen.line;
    end
    if (answer_accept) begin
      d2h_snprsp_opcode <= answer_chosen.op;
      d2h_snprsp_id     <= answer_chosen.id;
    end
  end

  // responses to host requests
  if (DEVICE_MEM) begin : g_host_rsp
    logic rsp_available;

    sea_credit_counter #(
        .MAX(D2H_RSP_CREDITS)
    ) u_rsp_credits (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (1'b0),
        .load_value('0),
        .spend     (host_rsp_valid && host_rsp_ready),
        .give      (d2h_rsp_credit && link_up),
        .count     (rsp_credits),
        .available (rsp_available)
    );

    assign host_rsp_ready = link_up && rsp_available;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        d2h_rsp_valid <= 1'b0;
      end else begin
        d2h_rsp_valid <= host_rsp_valid && host_rsp_ready;
      end
    end

    always_ff @(posedge clk) begin
      if (host_rsp_valid && host_rsp_ready) begin
        d2h_rsp_opcode <= host_rsp.op;
        d2h_rsp_tag    <= host_rsp.tag;
      end
    end
  end else begin : g_no_host_rsp
    // the h build has no host requests, so nothing answers them
    // verilator lint_off UNUSEDSIGNAL
    logic unused_rsp;
    assign unused_rsp = ^{host_rsp_valid, host_rsp, d2h_rsp_credit};
    // verilator lint_on UNUSEDSIGNAL

    assign host_rsp_ready = 1'b0;
    assign rsp_credits    = '0;
    assign d2h_rsp_valid  = 1'b0;
    assign d2h_rsp_opcode = '0;
    assign d2h_rsp_tag    = '0;
  end

endmodule
