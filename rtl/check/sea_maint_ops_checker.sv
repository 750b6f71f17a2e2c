module sea_maint_ops_checker
  import sea_pkg::*;
#(
    parameter  bit          DEVICE_MEM = 1'b0,
    parameter  int unsigned WAITS      = 16,
    localparam int unsigned FREE_W     = $clog2(WAITS + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic    [FREE_W-1:0] wait_free,
    input logic                 port_room,
    input logic                 ops_active,
    input logic                 claim,
    input logic                 entry_alloc,
    input op_src_e              entry_source,
    input op_src_e              op_source
);

  localparam int unsigned FLIP_RESERVE = DEVICE_MEM ? 1 : 0;

  op_src_e claim_source;

  assign claim_source = entry_alloc ? entry_source : op_source;

  // a port request or prefetch leaves the flip's entry, and one more while operations run
  a_port_leaves_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_room |-> 32'(wait_free) >= FLIP_RESERVE + 1 + 32'(ops_active));

  // maintenance leaves the flip's entry
  a_maint_leaves_flip_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim && claim_source == OP_SRC_MAINT |-> 32'(wait_free) >= FLIP_RESERVE + 1);

endmodule
