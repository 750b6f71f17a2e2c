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
    input  resource_t                  kill_resource,
    // verilator lint_off UNUSEDSIGNAL
    // only the kind, source, origin and wait entry are read
    input  pipe_op_t                   s3_op,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       done_valid,
    input  logic                       fill_released,
    input  logic      [     FILLS-1:0] fill_settled,
    input  logic                       victim_released,
    input  logic      [WAIT_IDX_W-1:0] ring_index,
    output logic                       ring_blocked,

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
  localparam int unsigned OWNER_W = $clog2(OWNERS);

  logic      [FILLS-1:0] settled_q;
  resource_t             released;
  resource_t             released_q;
  resource_t             ring_wait_q;
  logic                  flip_killed;
  logic                  flip_kill;
  logic                  op_wait_q;
  logic      [WAITS-1:0] flip_entry_q;

  function automatic logic [FILL_IDX_W:0] owner_number(owner_t origin);
    return origin.victim ? (FILL_IDX_W + 1)'(FILLS) + (FILL_IDX_W + 1)'(origin.index)
                         : (FILL_IDX_W + 1)'(origin.index);
  endfunction

  // releases by kind, seen a cycle late like the free mshr and fill picks. a way of a set
  // frees when a fill of that set settles or gives up
  always_comb begin
    released.mshr   = done_valid;
    released.fill   = fill_released;
    released.victim = victim_released;
    released.way    = fill_released || (fill_settled & ~settled_q) != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_q  <= '0;
      released_q <= '0;
    end else begin
      settled_q  <= fill_settled;
      released_q <= released;
    end
  end

  // draining heads killed for want of a resource sit out until a resource of that kind is
  // released, or their owner stops draining. a kill in the cycle that sees the release does
  // not wait, since its resource may be the one released
  resource_t [ OWNERS-1:0] owner_wait_q;
  logic      [ OWNERS-1:0] owner_waiting;
  logic      [ OWNERS-1:0] draining;
  logic      [ OWNERS-1:0] candidates;
  logic                    reentry_kill;
  logic      [OWNER_W-1:0] killed_owner;

  assign draining = {victim_draining, fill_draining};
  assign reentry_kill = s3_op.kind == OP_PORT && s3_op.source == SRC_REENTRY
                        && (kill_resource & ~released_q) == kill_resource;
  assign killed_owner = OWNER_W'(owner_number(s3_op.origin));

  always_ff @(posedge clk) begin
    if (!rst_n) owner_wait_q <= '0;
    else begin
      for (int unsigned o = 0; o < OWNERS; o++) begin
        if (!draining[o] || (owner_wait_q[o] & released_q) != '0) begin
          owner_wait_q[o] <= '0;
        end
      end
      if (reentry_kill && kill_resource != '0) owner_wait_q[killed_owner] <= kill_resource;
    end
  end

  always_comb begin
    for (int unsigned o = 0; o < OWNERS; o++) owner_waiting[o] = owner_wait_q[o] != '0;
  end

  assign candidates = draining & owner_nonempty & ~owner_waiting;

  // round robin over the draining owners from a registered pointer; the choice is registered
  // too, so the owner tables stay off the s0 pick. it is taken only while its owner still
  // drains and its list holds a waiter
  logic   [ OWNERS-1:0] turn_q;
  logic   [ OWNERS-1:0] turn_candidates;
  logic   [ OWNERS-1:0] pick;
  logic   [ OWNERS-1:0] taken;
  logic   [OWNER_W-1:0] origin_owner;
  logic                 reentry_found;
  owner_t               reentry_choice;
  logic                 reentry_pick_q;
  logic                 reentry_draining;

  assign turn_candidates = candidates & turn_q;
  assign pick = turn_candidates != '0 ? turn_candidates & (~turn_candidates + 1'b1)
                                      : candidates & (~candidates + 1'b1);
  assign reentry_found = candidates != '0;

  always_comb begin
    reentry_choice = '0;
    for (int unsigned o = 0; o < OWNERS; o++) begin
      if (pick[o]) begin
        reentry_choice.victim = o >= FILLS;
        reentry_choice.index  = o >= FILLS ? FILL_IDX_W'(o - FILLS) : FILL_IDX_W'(o);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reentry_pick_q <= 1'b0;
      reentry_origin <= '0;
    end else begin
      reentry_pick_q <= reentry_found;
      reentry_origin <= reentry_choice;
    end
  end

  assign origin_owner = OWNER_W'(owner_number(reentry_origin));
  assign taken = OWNERS'(1) << origin_owner;

  always_ff @(posedge clk) begin
    if (!rst_n) turn_q <= '1;
    else if (reentry_take) turn_q <= ~(taken | (taken - 1'b1));
  end

  assign reentry_draining = reentry_origin.victim
                            ? victim_draining[reentry_origin.index[VICTIM_IDX_W-1:0]]
                            : fill_draining[reentry_origin.index[$clog2(
      FILLS
  )-1:0]];
  assign reentry_valid = reentry_pick_q && reentry_draining && !reentry_busy && peek_b_valid
                         && !owner_waiting[origin_owner];

  assign peek_b_owner = owner_number(reentry_origin);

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

  // the replay ring stops while an op from the port or the ring waits for a resource, until a
  // resource of a kind it lacks is released
  logic      ring_kill;
  resource_t ring_released;

  assign ring_kill = s3_op.kind == OP_PORT && s3_op.source != SRC_REENTRY
                     && kill_resource != '0 && (kill_resource & ~released_q) == kill_resource;
  assign ring_released = ring_wait_q & released_q;

  // a release ends the old wait before a kill of the same cycle starts a new one, so the new
  // wait is never dropped and op_wait_q below never outlives the wait it belongs to
  always_ff @(posedge clk) begin
    if (!rst_n) ring_wait_q <= '0;
    else begin
      ring_wait_q <= (ring_released != '0 ? '0 : ring_wait_q) | (ring_kill ? kill_resource : '0);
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
  assign flip_killed = s3_op.kind == OP_PORT && s3_op.source != SRC_REENTRY && flip_entry(
      s3_op.wait_index
  );
  assign flip_kill = ring_kill && flip_killed;

  always_ff @(posedge clk) begin
    if (!rst_n) op_wait_q <= 1'b0;
    else op_wait_q <= (ring_released == '0 && op_wait_q) || flip_kill;
  end

  assign ring_blocked = ring_wait_q != '0 && !(flip_entry(ring_index) && !op_wait_q);

endmodule
