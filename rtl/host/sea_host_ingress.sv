module sea_host_ingress
  import sea_pkg::*;
#(
    parameter  int unsigned BANKS        = 4,
    parameter  bit          DEVICE_MEM   = 1'b0,
    localparam int unsigned RSP_OPCODE_W = $bits(h2d_rsp_op_e)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic link_established,
    input  logic awaiting_ack,
    input  logic ingress_open,
    output logic reset_ack,

    // BiasAcquire sent, d build
    input logic acquire_sent,

    // link, host to device responses
    input  logic                    h2d_rsp_valid,
    input  logic [RSP_OPCODE_W-1:0] h2d_rsp_opcode,
    input  logic                    h2d_rsp_with_data,
    input  logic [  LINK_TAG_W-1:0] h2d_rsp_tag,
    output logic                    h2d_rsp_credit,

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

    // banks
    output logic      [ BANKS-1:0] bank_rsp_valid,
    output h2d_rsp_t               bank_rsp,
    output logic      [ BANKS-1:0] bank_data_valid,
    output link_tag_t              bank_data_tag,
    output logic                   bank_data_beat,
    output logic                   bank_data_poison,
    output logic      [BEAT_W-1:0] bank_data,

    // device memory unit, d build; host write beats share the bank data register
    output logic                    host_req_valid,
    output h2d_req_t                host_req,
    input  logic                    host_req_free,
    output logic                    host_data_valid,
    output logic     [BEAT_W/8-1:0] host_data_mask,
    output logic                    bias_grant,

    // protocol errors, dropped messages
    output logic                  rsp_error,
    output logic [BANK_IDX_W-1:0] rsp_error_bank,
    output logic                  data_error,
    output logic [BANK_IDX_W-1:0] data_error_bank
);

  logic                        rsp_in_valid;
  h2d_rsp_t                    rsp_in;
  logic                        rsp_to_bank;
  logic                        rsp_to_bias;
  logic                        rsp_bank_legal;
  logic                        rsp_is_ack;
  logic                        rsp_accept;
  logic                        bias_accept;

  logic                        data_in_valid;
  h2d_data_kind_e              data_in_kind;
  link_tag_t                   data_in_tag;
  logic                        data_in_beat;
  logic                        data_in_poison;
  logic           [BEAT_W-1:0] data_in;
  logic                        data_to_bank;
  logic                        data_to_host;
  logic                        data_accept;
  logic                        write_accept;

  // the flip sequencer has one BiasAcquire out at a time; the count leaves room for more
  localparam int unsigned ACQUIRE_CNT_W = 2;
  logic [ACQUIRE_CNT_W-1:0] acquires_out;

  // input registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_in_valid  <= 1'b0;
      data_in_valid <= 1'b0;
    end else begin
      rsp_in_valid  <= h2d_rsp_valid;
      data_in_valid <= h2d_data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (h2d_rsp_valid) begin
      rsp_in.op        <= h2d_rsp_op_e'(h2d_rsp_opcode);
      rsp_in.with_data <= h2d_rsp_with_data;
      rsp_in.tag       <= link_tag_t'(h2d_rsp_tag);
    end
    if (h2d_data_valid) begin
      data_in_kind   <= h2d_data_kind_e'(h2d_data_kind);
      data_in_tag    <= link_tag_t'(h2d_data_tag);
      data_in_beat   <= h2d_data_beat;
      data_in_poison <= h2d_data_poison;
      data_in        <= h2d_data_data;
    end
  end

  // response decode, BiasGrant carries the all-ones tag
  always_comb begin
    unique case (rsp_in.op)
      HRSP_GRANT_S, HRSP_GRANT_E, HRSP_GRANT_M, HRSP_RETRY, HRSP_WB_ACK: begin
        rsp_to_bank = rsp_bank_legal;
        rsp_to_bias = 1'b0;
      end
      HRSP_BIAS_GRANT: begin
        rsp_to_bank = 1'b0;
        rsp_to_bias = DEVICE_MEM && (rsp_in.tag == '1) && (acquires_out != '0);
      end
      default: begin
        rsp_to_bank = 1'b0;
        rsp_to_bias = 1'b0;
      end
    endcase
  end

  assign rsp_bank_legal = (32'(rsp_in.tag.bank) < BANKS);
  assign rsp_is_ack = (rsp_in.op == HRSP_LINK_RESET_ACK);
  assign reset_ack = rsp_in_valid && rsp_is_ack && awaiting_ack;

  // a late link reset ack spent no credit and gets none back
  assign rsp_accept = rsp_in_valid && link_established && rsp_to_bank;
  assign bias_accept = rsp_in_valid && link_established && rsp_to_bias;
  assign rsp_error = rsp_in_valid && link_established && !rsp_to_bank && !rsp_to_bias;
  assign rsp_error_bank = rsp_in.tag.bank;

  // BiasAcquires out without their BiasGrant
  always_ff @(posedge clk) begin
    if (!rst_n) acquires_out <= '0;
    else acquires_out <= acquires_out + ACQUIRE_CNT_W'(acquire_sent) - ACQUIRE_CNT_W'(bias_accept);
  end

  // data decode, host writes are a d build message
  assign data_to_bank = (data_in_kind == HDATA_GRANT) && (32'(data_in_tag.bank) < BANKS);
  assign data_to_host = DEVICE_MEM && (data_in_kind == HDATA_HOST_WR);
  assign data_accept = data_in_valid && ingress_open && data_to_bank;
  assign write_accept = data_in_valid && ingress_open && data_to_host;
  assign data_error = data_in_valid && ingress_open && !data_to_bank && !data_to_host;
  assign data_error_bank = data_in_tag.bank;

  // delivery and credit return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_rsp_valid  <= '0;
      bank_data_valid <= '0;
      host_data_valid <= 1'b0;
      bias_grant      <= 1'b0;
      h2d_rsp_credit  <= 1'b0;
      h2d_data_credit <= 1'b0;
    end else begin
      bank_rsp_valid  <= rsp_accept ? (BANKS'(1) << rsp_in.tag.bank) : '0;
      bank_data_valid <= data_accept ? (BANKS'(1) << data_in_tag.bank) : '0;
      host_data_valid <= write_accept;
      bias_grant      <= bias_accept;
      h2d_rsp_credit  <= rsp_in_valid && link_established && !rsp_is_ack;
      h2d_data_credit <= data_in_valid && ingress_open;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_accept) begin
      bank_rsp <= rsp_in;
    end
    if (data_accept || write_accept) begin
      bank_data_tag    <= data_in_tag;
      bank_data_beat   <= data_in_beat;
      bank_data_poison <= data_in_poison;
      bank_data        <= data_in;
    end
  end

  // host requests, d build
  if (DEVICE_MEM) begin : g_host_requests
    logic                req_in_valid;
    logic [BEAT_W/8-1:0] mask_in;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_in_valid   <= 1'b0;
        h2d_req_credit <= 1'b0;
      end else begin
        req_in_valid   <= h2d_req_valid;
        h2d_req_credit <= host_req_free && ingress_open;
      end
    end

    always_ff @(posedge clk) begin
      if (h2d_req_valid) begin
        host_req.op   <= h2d_req_op_e'(h2d_req_opcode);
        host_req.tag  <= h2d_req_tag;
        host_req.line <= h2d_req_line;
      end
      if (h2d_data_valid) begin
        mask_in <= h2d_data_mask;
      end
      if (write_accept) begin
        host_data_mask <= mask_in;
      end
    end

    // requests before LinkResetAck are dropped and earn no credit
    assign host_req_valid = req_in_valid && ingress_open;
  end else begin : g_no_host_requests
    // the h build's home sends no host requests, and the write mask qualifies only them
    // verilator lint_off UNUSEDSIGNAL
    logic unused_requests;
    assign unused_requests = ^{h2d_req_valid, h2d_req_opcode, h2d_req_tag, h2d_req_line,
        h2d_data_mask, host_req_free};
    // verilator lint_on UNUSEDSIGNAL

    assign host_req_valid = 1'b0;
    assign host_req = '0;
    assign host_data_mask = '0;
    assign h2d_req_credit = 1'b0;
  end

endmodule
