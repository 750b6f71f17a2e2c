module sea_pf_walk
  import sea_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter int unsigned WALKER_INDEX = 0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              enable,
    input  logic       [                 7:0] timeout,
    input  logic                              start,
    input  hint_t                             start_hint,
    output logic                              active,
    output logic       [     STREAM_ID_W-1:0] stream,
    input  logic                              use_valid,
    input  logic       [     STREAM_ID_W-1:0] use_stream,
    input  logic       [     LINE_ADDR_W-1:0] use_line,
    output logic                              probe_valid,
    output probe_t                            probe,
    input  logic                              probe_grant,
    input  logic                              answer_valid,
    input  probe_tag_t                        answer_tag,
    input  logic                              answer_child,
    input  logic       [          ADDR_W-1:0] answer_pointer,
    output logic                              answer_own,
    output logic                              child_accepted,
    output logic                              overflow,
    output logic       [FRONTIER_COUNT_W-1:0] frontier_count
);

  localparam int unsigned HISTORY_W = $clog2(HISTORY_DEPTH);
  localparam int unsigned IDLE_W = 12;

  typedef struct packed {
    logic [ADDR_W-1:0]  node;
    logic [LEVEL_W-1:0] level;
  } node_t;

  typedef struct packed {
    logic                   busy;
    logic [ADDR_W-1:0]      node;
    logic [LEVEL_W-1:0]     level;
    logic [MAX_OFFSETS-1:0] waiting;
    logic [MAX_OFFSETS-1:0] answered;
  } slot_t;

  typedef struct packed {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] line;
    logic [LEVEL_W-1:0]     level;
  } history_t;

  hint_t                           walk;
  logic     [      WALK_GEN_W-1:0] gen;
  logic     [         LEVEL_W-1:0] used_level;
  logic     [          IDLE_W-1:0] idle;
  slot_t                           slot              [   NODE_SLOTS];
  history_t                        history           [HISTORY_DEPTH];
  logic     [       HISTORY_W-1:0] history_next;

  logic                            root_pending;
  logic                            push;
  logic                            push_ready;
  node_t                           push_node;
  logic                            head_valid;
  node_t                           head;
  logic                            pop;
  logic     [FRONTIER_COUNT_W-1:0] count;
  logic                            free_slot_valid;
  logic     [      SLOT_IDX_W-1:0] free_slot;
  logic                            within_depth;
  logic                            same_level;
  logic                            idle_out;
  logic                            done;

  logic                            candidate_valid;
  logic     [      SLOT_IDX_W-1:0] candidate_slot;
  logic     [    OFFSET_IDX_W-1:0] candidate_index;
  logic     [          ADDR_W-1:0] candidate_address;

  logic                            match_valid;
  logic     [         LEVEL_W-1:0] match_level;
  logic     [         LEVEL_W-1:0] answered_level;
  logic                            own_answer;

  assign stream = walk.stream;
  assign frontier_count = count;

  // frontier, emptied by a new hint
  sea_fifo #(
      .T    (node_t),
      .DEPTH(FRONTIER_DEPTH)
  ) u_frontier (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (start || !active),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (push_node),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (count)
  );

  // answers of a dropped walk carry an old generation
  assign own_answer = answer_valid && active && !start && (answer_tag.gen == gen)
      && slot[answer_tag.slot].busy;
  assign answered_level = slot[answer_tag.slot].level;
  assign answer_own = own_answer;
  assign child_accepted = own_answer && answer_child;
  // the frontier is emptied as a walk starts, so the root goes in a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_pending <= 1'b0;
    end else begin
      root_pending <= start;
    end
  end

  assign push = root_pending || (child_accepted && push_ready);
  assign overflow = child_accepted && !push_ready;

  always_comb begin
    push_node.node  = answer_pointer;
    push_node.level = (answered_level == '1) ? answered_level : answered_level + 1'b1;
    if (root_pending) begin
      push_node.node  = walk.base;
      push_node.level = '0;
    end
  end

  // a node is expanded while its children stay within depth levels of the last use
  always_comb begin
    free_slot_valid = 1'b0;
    free_slot = '0;
    for (int s = NODE_SLOTS - 1; s >= 0; s--) begin
      if (!slot[s].busy) begin
        free_slot_valid = 1'b1;
        free_slot = SLOT_IDX_W'(s);
      end
    end
  end

  assign within_depth = ({1'b0, head.level} < {1'b0, used_level} + (LEVEL_W + 1)'(walk.depth));

  // nodes in flight share one level, so every level is prefetched before the next
  always_comb begin
    same_level = 1'b1;
    for (int s = 0; s < NODE_SLOTS; s++) begin
      if (slot[s].busy && slot[s].level != head.level) same_level = 1'b0;
    end
  end

  assign pop = active && !start && head_valid && free_slot_valid && within_depth && same_level;

  // next probe: lowest busy slot, lowest offset not yet sent
  always_comb begin
    candidate_valid = 1'b0;
    candidate_slot  = '0;
    candidate_index = '0;
    for (int s = NODE_SLOTS - 1; s >= 0; s--) begin
      for (int i = MAX_OFFSETS - 1; i >= 0; i--) begin
        if (slot[s].busy && slot[s].waiting[i]) begin
          candidate_valid = 1'b1;
          candidate_slot  = SLOT_IDX_W'(s);
          candidate_index = OFFSET_IDX_W'(i);
        end
      end
    end
  end

  assign candidate_address = slot[candidate_slot].node + ADDR_W'(walk.offsets[candidate_index]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid <= 1'b0;
      probe       <= '0;
    end else if (start || !active) begin
      probe_valid <= 1'b0;
    end else if (!probe_valid || probe_grant) begin
      probe_valid      <= candidate_valid;
      probe.line       <= candidate_address[ADDR_W-1:LINE_OFF_W];
      probe.word       <= candidate_address[LINE_OFF_W-1:3];
      probe.stream     <= walk.stream;
      probe.tag.walker <= WALKER_IDX_W'(WALKER_INDEX);
      probe.tag.gen    <= gen;
      probe.tag.slot   <= candidate_slot;
      probe.tag.index  <= candidate_index;
    end
  end

  // node slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NODE_SLOTS; s++) begin
        slot[s] <= '0;
      end
    end else if (start || !active) begin
      for (int s = 0; s < NODE_SLOTS; s++) begin
        slot[s].busy <= 1'b0;
      end
    end else begin
      for (int s = 0; s < NODE_SLOTS; s++) begin
        logic [MAX_OFFSETS-1:0] answered_now;
        answered_now = slot[s].answered;
        if (own_answer && answer_tag.slot == SLOT_IDX_W'(s)) begin
          answered_now[answer_tag.index] = 1'b1;
        end
        if (pop && free_slot == SLOT_IDX_W'(s)) begin
          slot[s].busy <= 1'b1;
          slot[s].node <= {head.node[ADDR_W-1:3], 3'b000};
          slot[s].level <= head.level;
          slot[s].answered <= '0;
          for (int i = 0; i < MAX_OFFSETS; i++) begin
            slot[s].waiting[i] <= (3'(i) < walk.count);
          end
        end else if (slot[s].busy) begin
          if ((!probe_valid || probe_grant) && candidate_valid
              && candidate_slot == SLOT_IDX_W'(s)) begin
            slot[s].waiting[candidate_index] <= 1'b0;
          end
          slot[s].answered <= answered_now;
          if (&(answered_now | offset_mask(walk.count))) begin
            slot[s].busy <= 1'b0;
          end
        end
      end
    end
  end

  // offsets the hint does not use
  function automatic logic [MAX_OFFSETS-1:0] offset_mask(logic [2:0] used);
    for (int i = 0; i < MAX_OFFSETS; i++) begin
      offset_mask[i] = !(3'(i) < used);
    end
  endfunction

  // uses of prefetched nodes move the depth window and keep the walk alive
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_valid <= 1'b0;
      match_level <= '0;
    end else begin
      match_valid <= 1'b0;
      match_level <= '0;
      if (use_valid && active && use_stream == walk.stream) begin
        for (int h = 0; h < HISTORY_DEPTH; h++) begin
          if (history[h].valid && history[h].line == use_line) begin
            match_valid <= 1'b1;
            match_level <= history[h].level;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int h = 0; h < HISTORY_DEPTH; h++) begin
        history[h] <= '0;
      end
      history_next <= '0;
    end else if (start) begin
      for (int h = 0; h < HISTORY_DEPTH; h++) begin
        history[h].valid <= 1'b0;
      end
      history[0].valid <= 1'b1;
      history[0].line  <= start_hint.base[ADDR_W-1:LINE_OFF_W];
      history[0].level <= '0;
      history_next     <= HISTORY_W'(1);
    end else if (child_accepted) begin
      history[history_next].valid <= 1'b1;
      history[history_next].line  <= answer_pointer[ADDR_W-1:LINE_OFF_W];
      history[history_next].level <= push_node.level;
      history_next                <= history_next + 1'b1;
    end
  end

  // walk state
  assign idle_out = (idle >= {timeout, 4'b0000});
  assign done = !root_pending && !head_valid && (slot_busy() == '0) && !probe_valid;

  function automatic logic [NODE_SLOTS-1:0] slot_busy();
    for (int s = 0; s < NODE_SLOTS; s++) begin
      slot_busy[s] = slot[s].busy;
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      walk       <= '0;
      gen        <= '0;
      used_level <= '0;
      idle       <= '0;
    end else if (!enable) begin
      active <= 1'b0;
    end else if (start) begin
      active     <= 1'b1;
      walk       <= start_hint;
      gen        <= gen + 1'b1;
      used_level <= '0;
      idle       <= '0;
    end else if (active) begin
      if (idle_out || done) begin
        active <= 1'b0;
      end
      if (match_valid) begin
        if (match_level > used_level) used_level <= match_level;
      end
      // a walk still being answered is not idle, so one hinted well ahead of its first use is
      // not cut off while it fetches
      if (match_valid || own_answer) begin
        idle <= '0;
      end else if (!idle_out) begin
        idle <= idle + 1'b1;
      end
    end
  end

endmodule
