module sea_bank_replay_wrap
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned FILLS      = 26,
    parameter  int unsigned WAITS      = 32,
    parameter  bit          DEVICE_MEM = 1'b1,
    localparam int unsigned OWNERS     = FILLS + VICTIMS_PER_BANK
) (
    input logic clk,
    input logic rst_n,

    // s3 kill and list updates
    input  logic                                  s3_kill,
    input  logic [           1:0]                 kill_front_count,
    input  logic [           2:0][WAIT_IDX_W-1:0] kill_front_items,
    input  logic [           1:0]                 kill_tail_count,
    input  logic [           2:0][WAIT_IDX_W-1:0] kill_tail_items,
    input  logic                                  owner_front_valid,
    input  logic [  FILL_IDX_W:0]                 owner_front_owner,
    input  logic [WAIT_IDX_W-1:0]                 owner_front_index,
    input  logic                                  append_valid,
    input  logic [  FILL_IDX_W:0]                 append_owner,
    input  logic [WAIT_IDX_W-1:0]                 append_index,
    input  logic                                  splice_valid,
    input  logic [  FILL_IDX_W:0]                 splice_owner,
    input  logic                                  reentry_done,
    output logic                                  kill_q,
    output logic                                  squash,

    // s1 op squashed after a kill
    input logic     s1_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the kind, source, origin and wait entry are read
    input pipe_op_t s1_op,
    // verilator lint_on UNUSEDSIGNAL

    // same-line order against queued replays
    input  logic                   s3_load,
    input  logic                   s2_ring_match,
    input  logic [LINE_ADDR_W-1:0] s3_line,
    output logic                   ring_match,

    // s6 replays
    input logic                   s6_replay,
    input logic [ WAIT_IDX_W-1:0] s6_replay_index,
    input logic [LINE_ADDR_W-1:0] s6_replay_line,

    // wait entries of flip operations
    input logic [WAITS-1:0] flip_entries,

    // ring and wait list updates
    output logic [           2:0]                 ring_front_count,
    output logic [           4:0][WAIT_IDX_W-1:0] ring_front_items,
    output logic [           2:0]                 ring_tail_count,
    output logic [           3:0][WAIT_IDX_W-1:0] ring_tail_items,
    output logic                                  list_append_valid,
    output logic [  FILL_IDX_W:0]                 list_append_owner,
    output logic [WAIT_IDX_W-1:0]                 list_append_index,
    output logic                                  list_splice_valid,
    output logic [  FILL_IDX_W:0]                 list_splice_owner,
    output logic                                  list_front_valid,
    output logic [  FILL_IDX_W:0]                 list_front_owner,
    output logic [WAIT_IDX_W-1:0]                 list_front_index,
    output logic                                  list_reentry_done,

    // owners with waiters
    input  logic [OWNERS-1:0] owner_nonempty,
    output logic [ FILLS-1:0] fill_arrival,
    output logic [OWNERS-1:0] owner_busy
);

  pipe_op_t s1_bank;

  // a victim origin carries its entry in the low index bits only
  always_comb begin
    s1_bank = s1_op;
    if (s1_op.origin.victim) s1_bank.origin.index[FILL_IDX_W-1:VICTIM_IDX_W] = '0;
  end

  sea_bank_replay #(
      .FILLS     (FILLS),
      .WAITS     (WAITS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_replay (
      .*,
      .s1_op(s1_bank)
  );

endmodule
