module sea_bank_flip_wait_checker
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned FILLS  = 10,
    parameter  int unsigned WAITS  = 16,
    parameter  int unsigned OWNERS = 18,
    localparam int unsigned IDX_W  = $clog2(WAITS),
    localparam int unsigned FILL_W = $clog2(FILLS)
) (
    input logic clk,
    input logic rst_n,

    // wait lists
    input logic [ WAITS-1:0] flip_entries,
    input logic [OWNERS-1:0] list_nonempty,
    input logic [ IDX_W-1:0] list_head    [OWNERS],
    input logic [ IDX_W-1:0] list_tail    [OWNERS],
    input logic [ IDX_W-1:0] list_next    [ WAITS],

    // a flip operation's join at the front of a list
    input logic                                         front_join_valid,
    input logic [        FILL_IDX_W:0]                  front_join_owner,
    input logic [     LINE_ADDR_W-1:0]                  line,
    input logic [           FILLS-1:0]                  fill_valid,
    input logic [           FILLS-1:0]                  fill_settled,
    input logic [           FILLS-1:0][LINE_ADDR_W-1:0] fill_line,
    input logic [VICTIMS_PER_BANK-1:0]                  victim_valid,
    input logic [VICTIMS_PER_BANK-1:0]                  victim_acked,
    input logic [VICTIMS_PER_BANK-1:0][LINE_ADDR_W-1:0] victim_line
);

  // a list whose head waits for an mshr cannot move while a flip's mark holds every mshr of the
  // bank, and only the end of the flip frees one. a flip's operation behind any other waiter
  // could therefore hold its own flip for ever, so no list holds one there
  logic behind_waiter;

  always_comb begin
    behind_waiter = 1'b0;
    for (int unsigned o = 0; o < OWNERS; o++) begin
      logic [IDX_W-1:0] entry;
      logic             waiter_seen;
      logic             walking;
      entry       = list_head[o];
      waiter_seen = 1'b0;
      walking     = list_nonempty[o];
      for (int unsigned step = 0; step < WAITS; step++) begin
        if (walking) begin
          if (flip_entries[entry] && waiter_seen) behind_waiter = 1'b1;
          if (!flip_entries[entry]) waiter_seen = 1'b1;
          if (entry == list_tail[o]) walking = 1'b0;
          entry = list_next[entry];
        end
      end
    end
  end

  flip_op_not_behind_waiter :
  assert property (@(posedge clk) disable iff (!rst_n) !behind_waiter);

  // a flip's operation waits only for an owner of its line whose fill has not settled or whose
  // writeback is not acknowledged; it passes the waiters of every other owner
  logic                    front_owner_open;
  logic [      FILL_W-1:0] front_fill;
  logic [VICTIM_IDX_W-1:0] front_victim;

  assign front_fill   = front_join_owner[FILL_W-1:0];
  assign front_victim = VICTIM_IDX_W'(front_join_owner - (FILL_IDX_W + 1)'(FILLS));

  always_comb begin
    if (32'(front_join_owner) >= FILLS) begin
      front_owner_open = victim_valid[front_victim] && !victim_acked[front_victim]
                         && victim_line[front_victim] == line;
    end else begin
      front_owner_open = fill_valid[front_fill] && !fill_settled[front_fill]
                         && fill_line[front_fill] == line;
    end
  end

  flip_op_waits_for_open_owner :
  assert property (@(posedge clk) disable iff (!rst_n) front_join_valid |-> front_owner_open);

endmodule
