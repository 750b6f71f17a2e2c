module sea_bank_reentry_checker
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned FILLS        = 26,
    parameter  int unsigned OWNERS       = 34,
    // cycles one re-entry may hold the others back: its pass from s0 to s3 with s3's holds,
    // and the s0 slots that snoops, the ring and the port's turn take first
    parameter  int unsigned TAKE_WAIT    = 64,
    // cycles the unblocked ring may wait for s0 behind snoops and the port's turn
    parameter  int unsigned RING_WAIT    = 256,
    // cycles a free mshr or fill entry may stand beside a wait for one: the release reaches
    // the wait flags a cycle late and the free pick a cycle after that
    parameter  int unsigned WAKE_WAIT    = 3,
    localparam int unsigned REENTRY_WAIT = OWNERS * TAKE_WAIT
) (
    input logic clk,
    input logic rst_n,

    input logic      [          OWNERS-1:0] draining,
    input logic      [          OWNERS-1:0] owner_nonempty,
    input resource_t [          OWNERS-1:0] owner_wait,
    input logic                             reentry_take,
    input logic      [          OWNERS-1:0] taken,
    input logic                             reentry_busy,
    input logic                             list_reentry_done,
    input logic                             ring_valid,
    input logic                             ring_blocked,
    input logic                             ring_take,
    input logic                             s3_valid,
    input logic                             s3_stall,
    input pipe_op_t                         s3_op,
    input resource_t                        kill_resource,
    input logic      [VICTIMS_PER_BANK-1:0] victim_valid,
    input logic      [VICTIMS_PER_BANK-1:0] victim_closed,
    input resource_t                        ring_wait,
    input logic                             op_wait,
    input logic                             mshr_available,
    input logic                             fill_available
);

  localparam int unsigned COUNT_W = $clog2(REENTRY_WAIT + RING_WAIT + 1);

  logic [COUNT_W-1:0] owner_age_q [OWNERS];
  logic [COUNT_W-1:0] ring_age_q;
  logic [ OWNERS-1:0] owner_ready;

  // a draining owner with a waiter counts the cycles it is not held for a resource, until its
  // head is taken
  always_comb begin
    for (int unsigned o = 0; o < OWNERS; o++) begin
      owner_ready[o] = draining[o] && owner_nonempty[o] && owner_wait[o] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned o = 0; o < OWNERS; o++) owner_age_q[o] <= '0;
      ring_age_q <= '0;
    end else begin
      for (int unsigned o = 0; o < OWNERS; o++) begin
        if (!draining[o] || !owner_nonempty[o] || (reentry_take && taken[o])) owner_age_q[o] <= '0;
        else if (owner_ready[o]) owner_age_q[o] <= owner_age_q[o] + 1'b1;
      end
      if (!ring_valid || ring_take) ring_age_q <= '0;
      else if (!ring_blocked) ring_age_q <= ring_age_q + 1'b1;
    end
  end

  for (genvar o = 0; o < OWNERS; o++) begin : g_owner
    assert_reentry_progress :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(owner_age_q[o]) < REENTRY_WAIT);
  end

  assert_ring_progress :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ring_age_q) < RING_WAIT);

  // a wait the progress counts leave out must not outlive a free resource of its kind, or
  // a lost wakeup would hold its owner or the ring for good
  localparam int unsigned WAKE_W = $clog2(WAKE_WAIT + 1);

  logic              mshr_waited;
  logic              fill_waited;
  logic [WAKE_W-1:0] mshr_stale_q;
  logic [WAKE_W-1:0] fill_stale_q;

  always_comb begin
    mshr_waited = ring_wait.mshr;
    fill_waited = ring_wait.fill;
    for (int unsigned o = 0; o < OWNERS; o++) begin
      if (draining[o] && owner_wait[o].mshr) mshr_waited = 1'b1;
      if (draining[o] && owner_wait[o].fill) fill_waited = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_stale_q <= '0;
      fill_stale_q <= '0;
    end else begin
      if (!(mshr_waited && mshr_available)) mshr_stale_q <= '0;
      else if (32'(mshr_stale_q) < WAKE_WAIT) mshr_stale_q <= mshr_stale_q + 1'b1;
      if (!(fill_waited && fill_available)) fill_stale_q <= '0;
      else if (32'(fill_stale_q) < WAKE_WAIT) fill_stale_q <= fill_stale_q + 1'b1;
    end
  end

  assert_mshr_wakeup :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(mshr_stale_q) < WAKE_WAIT);
  assert_fill_wakeup :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fill_stale_q) < WAKE_WAIT);

  // one re-entry in flight, and a held head is never taken
  assert_reentry_one :
  assert property (@(posedge clk) disable iff (!rst_n) reentry_take |-> !reentry_busy);
  logic taken_held;

  always_comb begin
    taken_held = 1'b0;
    for (int unsigned o = 0; o < OWNERS; o++) begin
      if (taken[o] && owner_wait[o] != '0) taken_held = 1'b1;
    end
  end

  assert_reentry_held :
  assert property (@(posedge clk) disable iff (!rst_n) reentry_take |-> !taken_held);

  // one victim entry is always free or closed, and a closed entry has no waiters
  logic [VICTIMS_PER_BANK-1:0] victim_open;
  logic [VICTIMS_PER_BANK-1:0] closed_waiting;

  assign victim_open = victim_valid & ~victim_closed;

  always_comb begin
    for (int unsigned v = 0; v < VICTIMS_PER_BANK; v++) begin
      closed_waiting[v] = victim_valid[v] && victim_closed[v] && owner_nonempty[FILLS+v];
    end
  end

  assert_victim_spare :
  assert property (@(posedge clk) disable iff (!rst_n) victim_open != '1);
  assert_victim_closed :
  assert property (@(posedge clk) disable iff (!rst_n) closed_waiting == '0);

  // a kill names the resources it waits for only when s3 acts
  assert_kill_resource :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_resource != '0 |-> s3_valid && !s3_stall && s3_op.kind == OP_PORT);

  // a flip's operation at the ring's head is held only while the ring waits for the resource
  // that operation was killed for
  assert_op_wait_in_ring_wait :
  assert property (@(posedge clk) disable iff (!rst_n) op_wait |-> ring_wait != '0);

  // the re-entry in flight finishes
  assert_reentry_done :
  assert property (@(posedge clk) disable iff (!rst_n) list_reentry_done |-> reentry_busy);

endmodule
