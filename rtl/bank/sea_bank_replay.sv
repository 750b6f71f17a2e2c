module sea_bank_replay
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

    // s1 op squashed after a kill, and the replays behind s3
    // verilator lint_off UNUSEDSIGNAL
    // only the kind, source, origin, line and wait entry are read
    input logic     s1_valid,
    input pipe_op_t s1_op,
    input logic     s2_valid,
    input pipe_op_t s2_op,
    input logic     held_valid,
    input pipe_op_t held_op,
    // verilator lint_on UNUSEDSIGNAL

    // same-line order against replays behind s3 and queued ones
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

    // owners with waiters, and owners that ops in s1 to s3 name
    input  logic [OWNERS-1:0] owner_nonempty,
    input  logic [OWNERS-1:0] owner_pinned,
    output logic [ FILLS-1:0] fill_arrival,
    output logic [OWNERS-1:0] owner_busy
);

  localparam int unsigned WAIT_W = $clog2(WAITS);

  logic                                   s3_ring_match_q;
  logic                                   replay_behind;
  logic                                   s6_replay_q;
  logic [LINE_ADDR_W-1:0]                 s6_replay_line_q;
  logic [            1:0]                 kill_front_count_q;
  logic [            2:0][WAIT_IDX_W-1:0] kill_front_items_q;
  logic [            1:0]                 kill_tail_count_q;
  logic [            2:0][WAIT_IDX_W-1:0] kill_tail_items_q;
  logic                                   owner_front_valid_q;
  logic [   FILL_IDX_W:0]                 owner_front_owner_q;
  logic [ WAIT_IDX_W-1:0]                 owner_front_index_q;
  logic                                   reentry_done_q;

  // verilator lint_off UNUSEDSIGNAL
  // the index bits above the bank's wait entries are zero
  function automatic logic flip_entry(logic [WAIT_IDX_W-1:0] index);
    return DEVICE_MEM && flip_entries[index[WAIT_W-1:0]];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [FILL_IDX_W:0] peek_b_owner_of(owner_t origin);
    return origin.victim ? (FILL_IDX_W + 1)'(FILLS) + (FILL_IDX_W + 1)'(origin.index)
                         : (FILL_IDX_W + 1)'(origin.index);
  endfunction

  // a replay of the line behind the op or still queued, matched as the op moves into s3 and
  // kept while it waits there. the ring is matched in s2, and an op that s0 issues meanwhile
  // comes from the ring or the hold register, whose replays are matched a cycle before. a fresh
  // op reaching s3 cannot have been behind a kill, so only an s6 replay of the cycle before can
  // add one
  always_comb begin
    logic [LINE_ADDR_W-1:0] line;
    line = s3_load ? s2_op.req.line : s3_line;
    replay_behind = (s1_valid && s1_op.kind == OP_PORT && s1_op.source == SRC_REPLAY
                     && s1_op.req.line == line)
                    || (held_valid && held_op.kind == OP_PORT && held_op.source == SRC_REPLAY
                        && held_op.req.line == line)
                    || (!s3_load && s2_valid && s2_op.kind == OP_PORT
                        && s2_op.source == SRC_REPLAY && s2_op.req.line == line);
  end

  assign ring_match = s3_ring_match_q || (s6_replay_q && s6_replay_line_q == s3_line);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_ring_match_q <= 1'b0;
      s6_replay_q     <= 1'b0;
    end else begin
      s3_ring_match_q <= s3_load ? (s2_ring_match || replay_behind) : (ring_match || replay_behind);
      s6_replay_q <= s6_replay;
    end
  end

  always_ff @(posedge clk) begin
    s6_replay_line_q <= s6_replay_line;
  end

  // s3's kill and list updates reach the wait buffer and s0 through a register. in the cycle
  // after a kill s0 holds, and the port op it issued in the kill cycle, now in s1, is squashed
  // and returned behind the killed ones
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_q              <= 1'b0;
      kill_front_count_q  <= '0;
      kill_tail_count_q   <= '0;
      owner_front_valid_q <= 1'b0;
      list_append_valid   <= 1'b0;
      list_splice_valid   <= 1'b0;
      reentry_done_q      <= 1'b0;
    end else begin
      kill_q              <= s3_kill;
      kill_front_count_q  <= kill_front_count;
      kill_tail_count_q   <= kill_tail_count;
      owner_front_valid_q <= owner_front_valid;
      list_append_valid   <= append_valid;
      list_splice_valid   <= splice_valid;
      reentry_done_q      <= reentry_done;
    end
  end

  always_ff @(posedge clk) begin
    kill_front_items_q  <= kill_front_items;
    kill_tail_items_q   <= kill_tail_items;
    owner_front_owner_q <= owner_front_owner;
    owner_front_index_q <= owner_front_index;
    list_append_owner   <= append_owner;
    list_append_index   <= append_index;
    list_splice_owner   <= splice_owner;
  end

  assign squash = kill_q && s1_valid && s1_op.kind == OP_PORT;

  // the s6 replay is older than the killed ops, which are older than the squashed one. in the
  // d build a flip's operations go to the front ahead of them all, since the requests they would
  // follow may wait for an mshr that only the end of the flip frees
  always_comb begin
    logic [2:0] front;
    logic [2:0] tail;
    ring_front_items = '0;
    ring_tail_items  = '0;
    front            = '0;
    tail             = '0;

    // flip operations
    if (s6_replay && flip_entry(s6_replay_index)) begin
      ring_front_items[front] = s6_replay_index;
      front                   = front + 3'd1;
    end
    for (int unsigned i = 0; i < 3; i++) begin
      if (i < 32'(kill_front_count_q) && flip_entry(kill_front_items_q[i])) begin
        ring_front_items[front] = kill_front_items_q[i];
        front                   = front + 3'd1;
      end
    end
    for (int unsigned i = 0; i < 3; i++) begin
      if (i < 32'(kill_tail_count_q) && flip_entry(kill_tail_items_q[i])) begin
        ring_front_items[front] = kill_tail_items_q[i];
        front                   = front + 3'd1;
      end
    end
    if (squash && s1_op.source inside {SRC_REPLAY, SRC_FRESH} && flip_entry(s1_op.wait_index)) begin
      ring_front_items[front] = s1_op.wait_index;
      front                   = front + 3'd1;
    end

    // other requests in their order
    if (s6_replay && !flip_entry(s6_replay_index)) begin
      ring_front_items[front] = s6_replay_index;
      front                   = front + 3'd1;
    end
    for (int unsigned i = 0; i < 3; i++) begin
      if (i < 32'(kill_front_count_q) && !flip_entry(kill_front_items_q[i])) begin
        ring_front_items[front] = kill_front_items_q[i];
        front                   = front + 3'd1;
      end
    end
    if (squash && s1_op.source == SRC_REPLAY && !flip_entry(s1_op.wait_index)) begin
      ring_front_items[front] = s1_op.wait_index;
      front                   = front + 3'd1;
    end
    for (int unsigned i = 0; i < 3; i++) begin
      if (i < 32'(kill_tail_count_q) && !flip_entry(kill_tail_items_q[i])) begin
        ring_tail_items[tail] = kill_tail_items_q[i];
        tail                  = tail + 3'd1;
      end
    end
    if (squash && s1_op.source == SRC_FRESH && !flip_entry(s1_op.wait_index)) begin
      ring_tail_items[tail] = s1_op.wait_index;
      tail                  = tail + 3'd1;
    end
    ring_front_count = front;
    ring_tail_count  = tail;
  end

  assign list_front_valid = owner_front_valid_q || (squash && s1_op.source == SRC_REENTRY);
  assign list_front_owner = owner_front_valid_q ? owner_front_owner_q : peek_b_owner_of(
      s1_op.origin
  );
  assign list_front_index = owner_front_valid_q ? owner_front_index_q : s1_op.wait_index;
  assign list_reentry_done = reentry_done_q || (squash && s1_op.source == SRC_REENTRY);

  // fill lists that the wait buffer extends in this cycle
  always_comb begin
    for (int unsigned f = 0; f < FILLS; f++) begin
      fill_arrival[f] = (list_append_valid && list_append_owner == (FILL_IDX_W + 1)'(f))
                        || (list_front_valid && list_front_owner == (FILL_IDX_W + 1)'(f));
    end
  end

  // an owner that an op in s1 to s3 names, or with a waiter joining in the next cycle, is not
  // released. s3's joins and returns of this cycle name only pinned owners, so the release does
  // not wait for s3's decision
  always_comb begin
    owner_busy = owner_nonempty | owner_pinned;
    if (list_append_valid) owner_busy[list_append_owner[$clog2(OWNERS)-1:0]] = 1'b1;
    if (list_front_valid) owner_busy[list_front_owner[$clog2(OWNERS)-1:0]] = 1'b1;
  end

endmodule
