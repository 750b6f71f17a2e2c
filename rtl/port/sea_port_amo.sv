module sea_port_amo
  import sea_pkg::*;
  import sea_port_pkg::*;
(
    // address decode
    input  logic    [          2:0] addr,
    input  logic    [          7:0] len,
    input  logic    [          2:0] size,
    input  logic    [          1:0] burst,
    input  logic    [AMO_OPC_W-1:0] opcode,
    output logic                    is_atomic,
    output logic                    well_formed,
    output amo_op_e                 amo_op,
    output logic                    amo_wide,

    // write data of the one beat
    input  logic [           4:0] beat_offset,
    input  logic                  beat_wide,
    input  logic [AXI_STRB_W-1:0] wstrb,
    output logic                  strobes_ok
);

  logic [AXI_STRB_W-1:0] operand_lanes;

  assign is_atomic = (opcode == WOP_FETCH_ADD) || (opcode == WOP_SWAP) || (opcode == WOP_CMP_SWAP);
  assign well_formed = (len == 8'd0) && (size == 3'd2 || size == 3'd3)
                    && (burst == AXI_BURST_INCR)
                    && ((addr & (size[0] ? 3'b111 : 3'b011)) == 3'b000);
  assign amo_wide = (size == 3'd3);

  always_comb begin
    unique case (opcode)
      WOP_SWAP:     amo_op = AMO_SWAP;
      WOP_CMP_SWAP: amo_op = AMO_CAS;
      default:      amo_op = AMO_ADD;
    endcase
  end

  // operand strobes all set
  assign operand_lanes = beat_lanes(beat_wide ? 3'd3 : 3'd2, beat_offset);
  assign strobes_ok = (wstrb & operand_lanes) == operand_lanes;

endmodule
