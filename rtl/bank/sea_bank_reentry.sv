module sea_bank_reentry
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

    // draining owners
    input  logic   [           FILLS-1:0] fill_draining,
    input  logic   [VICTIMS_PER_BANK-1:0] victim_draining,
    input  logic   [          OWNERS-1:0] owner_nonempty,
    input  logic                          peek_b_valid,
    output logic   [        FILL_IDX_W:0] peek_b_owner,
    output logic                          reentry_valid,
    output owner_t                        reentry_origin,
    input  logic                          reentry_take,
    input  logic                          list_reentry_done,
    output logic                          reentry_busy,
    output owner_t                        reentry_busy_origin,

    // resource waits
    input  logic                      kill_for_resource,
    // verilator lint_off UNUSEDSIGNAL
    // only the kind and the wait entry are read
    input  pipe_op_t                  s3_op,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      done_valid,
    input  logic                      fill_released,
    input  logic                      victim_released,
    input  logic     [WAIT_IDX_W-1:0] ring_index,
    output logic                      ring_blocked,

    // wait entries of flip operations
    input  logic                     wait_alloc,
    // verilator lint_off UNUSEDSIGNAL
    // the index bits above the bank's wait entries are zero
    input  logic    [WAIT_IDX_W-1:0] wait_index,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     op_alloc,
    input  op_src_e                  op_alloc_source,
    output logic    [     WAITS-1:0] flip_entries
);

  localparam int unsigned WAIT_W = $clog2(WAITS);

  logic               replay_wait_q;
  logic               released_q;
  logic               flip_killed;
  logic               flip_kill;
  logic               op_wait_q;
  logic   [WAITS-1:0] flip_entry_q;

  // the draining owner whose head re-enters next, one at a time. fill lists go first, but
  // while a replay waits for a resource the victim lists do: a fill list's head that needs a
  // victim entry (a line operation's writeback) would otherwise re-enter for ever while the
  // victim entries wait for their own lists to drain
  logic               reentry_found;
  logic               victim_first;
  owner_t             reentry_choice;
  logic               reentry_pick_q;
  logic               reentry_draining;

  always_comb begin
    reentry_found  = 1'b0;
    reentry_choice = '0;
    for (int v = VICTIMS_PER_BANK - 1; v >= 0; v--) begin
      if (victim_draining[v] && owner_nonempty[FILLS+v]) begin
        reentry_found         = 1'b1;
        reentry_choice.victim = 1'b1;
        reentry_choice.index  = FILL_IDX_W'(v);
      end
    end
    victim_first = reentry_found && replay_wait_q;
    for (int f = int'(FILLS) - 1; f >= 0; f--) begin
      if (fill_draining[f] && owner_nonempty[f] && !victim_first) begin
        reentry_found         = 1'b1;
        reentry_choice.victim = 1'b0;
        reentry_choice.index  = FILL_IDX_W'(f);
      end
    end
  end

  // the choice is registered, so the owner tables stay off the s0 pick. it is taken only
  // while its owner still drains and its list holds a waiter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reentry_pick_q <= 1'b0;
      reentry_origin <= '0;
    end else begin
      reentry_pick_q <= reentry_found;
      reentry_origin <= reentry_choice;
    end
  end

  assign reentry_draining = reentry_origin.victim
                            ? victim_draining[reentry_origin.index[VICTIM_IDX_W-1:0]]
                            : fill_draining[reentry_origin.index[$clog2(
      FILLS
  )-1:0]];
  assign reentry_valid = reentry_pick_q && reentry_draining && !reentry_busy && peek_b_valid;

  function automatic logic [FILL_IDX_W:0] peek_b_owner_of(owner_t origin);
    return origin.victim ? (FILL_IDX_W + 1)'(FILLS) + (FILL_IDX_W + 1)'(origin.index)
                         : (FILL_IDX_W + 1)'(origin.index);
  endfunction

  assign peek_b_owner = peek_b_owner_of(reentry_origin);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reentry_busy        <= 1'b0;
      reentry_busy_origin <= '0;
    end else if (reentry_take) begin
      reentry_busy        <= 1'b1;
      reentry_busy_origin <= reentry_origin;
    end else if (list_reentry_done) begin
      reentry_busy <= 1'b0;
    end
  end

  // replays killed for want of an mshr, fill entry, way or victim entry wait for one to free.
  // a release is seen here a cycle late, and the free mshr and fill picks see it a cycle late
  // as well, so a kill in the cycle that sees a release does not wait: its resource may be the
  // one released
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_wait_q <= 1'b0;
      released_q    <= 1'b0;
    end else begin
      released_q <= done_valid || fill_released || victim_released;
      if (kill_for_resource && !released_q) replay_wait_q <= 1'b1;
      else if (released_q) replay_wait_q <= 1'b0;
    end
  end

  // wait entries that hold a flip's line operation
  always_ff @(posedge clk) begin
    if (!rst_n) flip_entry_q <= '0;
    else if (wait_alloc) begin
      flip_entry_q[wait_index[WAIT_W-1:0]] <= DEVICE_MEM && op_alloc
                                              && op_alloc_source != OP_SRC_MAINT;
    end
  end

  assign flip_entries = flip_entry_q;

  // verilator lint_off UNUSEDSIGNAL
  // the index bits above the bank's wait entries are zero
  function automatic logic flip_entry(logic [WAIT_IDX_W-1:0] index);
    return DEVICE_MEM && flip_entry_q[index[WAIT_W-1:0]];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // a flip's operation at the ring's head passes the wait of the requests behind it, which may
  // wait for an mshr that only the end of the flip frees. it waits only after its own kill for
  // a resource
  assign flip_killed = s3_op.kind == OP_PORT && flip_entry(s3_op.wait_index);
  assign flip_kill   = kill_for_resource && !released_q && flip_killed;

  always_ff @(posedge clk) begin
    if (!rst_n) op_wait_q <= 1'b0;
    else if (flip_kill) op_wait_q <= 1'b1;
    else if (released_q) op_wait_q <= 1'b0;
  end

  assign ring_blocked = replay_wait_q && !(flip_entry(ring_index) && !op_wait_q);

endmodule
