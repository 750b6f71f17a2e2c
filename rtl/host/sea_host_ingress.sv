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
    input  logic [    BEAT_W-1:0] h2d_data_data,
    output logic                  h2d_data_credit,

    // banks
    output logic      [ BANKS-1:0] bank_rsp_valid,
    output h2d_rsp_t               bank_rsp,
    output logic      [ BANKS-1:0] bank_data_valid,
    output link_tag_t              bank_data_tag,
    output logic                   bank_data_beat,
    output logic                   bank_data_poison,
    output logic      [BEAT_W-1:0] bank_data,

    // protocol errors, dropped messages
    output logic                  rsp_error,
    output logic [BANK_IDX_W-1:0] rsp_error_bank,
    output logic                  data_error,
    output logic [BANK_IDX_W-1:0] data_error_bank
);

  logic                        rsp_in_valid;
  h2d_rsp_t                    rsp_in;
  logic                        rsp_op_legal;
  logic                        rsp_bank_legal;
  logic                        rsp_is_ack;
  logic                        rsp_accept;

  logic                        data_in_valid;
  h2d_data_kind_e              data_in_kind;
  link_tag_t                   data_in_tag;
  logic                        data_in_beat;
  logic                        data_in_poison;
  logic           [BEAT_W-1:0] data_in;
  logic                        data_bank_legal;
  logic                        data_accept;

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

  // response decode
  always_comb begin
    unique case (rsp_in.op)
      HRSP_GRANT_S, HRSP_GRANT_E, HRSP_GRANT_M, HRSP_RETRY, HRSP_WB_ACK: rsp_op_legal = 1'b1;
      HRSP_BIAS_GRANT: rsp_op_legal = DEVICE_MEM;
      default: rsp_op_legal = 1'b0;
    endcase
  end

  assign rsp_bank_legal = (32'(rsp_in.tag.bank) < BANKS);
  assign rsp_is_ack = (rsp_in.op == HRSP_LINK_RESET_ACK);
  assign reset_ack = rsp_in_valid && rsp_is_ack && awaiting_ack;

  // a late link reset ack spent no credit and gets none back
  assign rsp_accept = rsp_in_valid && link_established && !rsp_is_ack && rsp_op_legal &&
      rsp_bank_legal;
  assign rsp_error = rsp_in_valid && link_established &&
      (rsp_is_ack || !rsp_op_legal || !rsp_bank_legal);
  assign rsp_error_bank = rsp_in.tag.bank;

  // data decode, host writes are a d build message
  assign data_bank_legal = (32'(data_in_tag.bank) < BANKS);
  assign data_accept = data_in_valid && ingress_open && (data_in_kind == HDATA_GRANT) &&
      data_bank_legal;
  assign data_error = data_in_valid && ingress_open && ((data_in_kind != HDATA_GRANT) ||
      !data_bank_legal);
  assign data_error_bank = data_in_tag.bank;

  // delivery and credit return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_rsp_valid  <= '0;
      bank_data_valid <= '0;
      h2d_rsp_credit  <= 1'b0;
      h2d_data_credit <= 1'b0;
    end else begin
      bank_rsp_valid  <= rsp_accept ? (BANKS'(1) << rsp_in.tag.bank) : '0;
      bank_data_valid <= data_accept ? (BANKS'(1) << data_in_tag.bank) : '0;
      h2d_rsp_credit  <= rsp_in_valid && link_established && !rsp_is_ack;
      h2d_data_credit <= data_in_valid && ingress_open;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_accept) begin
      bank_rsp <= rsp_in;
    end
    if (data_accept) begin
      bank_data_tag    <= data_in_tag;
      bank_data_beat   <= data_in_beat;
      bank_data_poison <= data_in_poison;
      bank_data        <= data_in;
    end
  end

endmodule
