module sea_bank_ops
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned BANK_INDEX = 0,
    parameter  int unsigned BANKS      = 4,
    parameter  int unsigned SETS       = 256,
    parameter  bit          DEVICE_MEM = 1'b0,
    parameter  int unsigned WAITS      = 16,
    localparam int unsigned SET_W      = $clog2(SETS),
    localparam int unsigned BANK_W     = $clog2(BANKS),
    localparam int unsigned COUNT_W    = $clog2(OP_DONE_DEPTH + 1),
    localparam int unsigned FREE_W     = $clog2(WAITS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    sea_bank_op_if.bank op,

    // wait buffer allocation, shared with the port
    input  logic                      wait_available,
    input  logic    [     FREE_W-1:0] wait_free,
    input  logic    [ WAIT_IDX_W-1:0] wait_index,
    input  logic                      port_valid,
    input  logic                      port_queued,
    output logic                      claim,
    output logic                      claim_unless_full,
    output logic                      port_room,
    output logic                      port_block,
    output logic                      alloc_valid,
    output req_op_e                   alloc_op,
    output logic    [LINE_ADDR_W-1:0] alloc_line,
    output op_src_e                   alloc_source,

    // s0
    output logic     s0_valid,
    output pipe_op_t s0_op,
    input  logic     s0_take,

    // set/way outcome in s3
    input logic                   setway_found,
    input logic [LINE_ADDR_W-1:0] setway_line,
    input logic                   setway_retry,
    input logic                   setway_finish,

    // completions
    input logic     s6_done_valid,
    input op_done_t s6_done,
    input logic     ack_done_valid,
    input op_done_t ack_done,

    output logic [COUNT_W-1:0] done_count
);

  localparam int unsigned QUEUE = 2;

  // wait entries kept from the port: in the d build one for a flip's operations, which can
  // find every other entry held by requests that only the end of the flip releases, and while
  // line operations run one more for them. a maintenance operation can sit on the wait list of
  // a miss that a flip's mark holds, so it leaves the flip's entry alone
  localparam int unsigned FLIP_RESERVE = DEVICE_MEM ? 1 : 0;
  // longest gap between two operations of a running command at a bank, with margin
  localparam int unsigned ACTIVE_HOLD = 16;
  localparam int unsigned ACTIVE_W = $clog2(ACTIVE_HOLD + 1);

  typedef enum logic [1:0] {
    SETWAY_IDLE   = 2'd0,
    SETWAY_READY  = 2'd1,
    SETWAY_FLIGHT = 2'd2,
    SETWAY_ENTRY  = 2'd3
  } setway_e;

  // operations by line with their wait entries, in the order of allocation
  logic     [            1:0]                  count_q;
  logic     [      QUEUE-1:0][LINE_ADDR_W-1:0] line_q;
  logic     [      QUEUE-1:0][ WAIT_IDX_W-1:0] index_q;
  logic                                        push;
  logic                                        pop;

  // one set/way operation until s3 has read its way, then its line until it has an entry
  setway_e                                     setway_q;
  req_op_e                                     code_q;
  op_src_e                                     source_q;
  logic     [      SET_W-1:0]                  set_q;
  logic     [  WAY_IDX_W-1:0]                  way_q;
  logic     [LINE_ADDR_W-1:0]                  found_q;
  logic                                        offer_setway;

  logic     [            1:0]                  slot_valid_q;
  line_op_t [            1:0]                  slot_q;
  logic     [            1:0]                  slot_want;
  logic                                        slot_push;
  logic                                        slot_pop;
  logic                                        pick;
  logic                                        maint_held;
  logic                                        head_valid;
  logic                                        head_ready;
  line_op_t                                    head;
  logic                                        turn_q;
  logic     [   ACTIVE_W-1:0]                  active_q;
  logic                                        flip_room_q;
  logic                                        op_room_q;
  logic                                        entry_want;
  logic                                        op_want;
  logic                                        room;
  logic                                        want_alloc;
  logic                                        accept;
  logic                                        entry_alloc;
  logic     [            1:0]                  done_in_valid;
  op_done_t [            1:0]                  done_in;
  op_done_t                                    done_head;

  // operations enter through two registers, so the ready leaves from a flop. a maintenance op
  // that waits for the wait entry kept for flips lets a flip's op behind it go first, because
  // that op may be what frees the entries
  // in the d build the registers hold one maintenance op at most, so two held maintenance ops
  // never keep a flip's op out of them. the room for one is stated before the offer, so that
  // the sequencers offer maintenance only when it will be taken
  assign maint_held = (slot_valid_q[0] && slot_q[0].source == OP_SRC_MAINT)
                      || (slot_valid_q[1] && slot_q[1].source == OP_SRC_MAINT);
  assign op.maint_room = !(DEVICE_MEM && maint_held);
  assign op.ready = !(slot_valid_q[0] && slot_valid_q[1])
                    && (op.maint_room || op.op.source != OP_SRC_MAINT);
  assign slot_push = op.valid && op.ready;

  assign slot_want[0] = op_wanted(slot_q[0].source, slot_q[0].by_setway);
  assign slot_want[1] = op_wanted(slot_q[1].source, slot_q[1].by_setway);
  assign pick = slot_valid_q[1] && !slot_want[0] && slot_want[1]
                && slot_q[1].source != OP_SRC_MAINT;
  assign head_valid = slot_valid_q[pick];
  assign head = slot_q[pick];
  assign slot_pop = head_valid && head_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else if (slot_pop) begin
      if (!pick) slot_valid_q[0] <= slot_valid_q[1] || slot_push;
      slot_valid_q[1] <= 1'b0;
    end else if (slot_push) begin
      if (slot_valid_q[0]) slot_valid_q[1] <= 1'b1;
      else slot_valid_q[0] <= 1'b1;
    end
  end

  // a push beside a pop finds the second register empty, so it lands in the first
  always_ff @(posedge clk) begin
    if (slot_pop && !pick) slot_q[0] <= slot_q[1];
    if (slot_push) slot_q[(slot_valid_q[0] && !slot_pop) ? 1 : 0] <= op.op;
  end

  // the reserve for line operations holds while any were offered in the last few cycles
  always_ff @(posedge clk) begin
    if (!rst_n) active_q <= '0;
    else if (head_valid || count_q != '0 || setway_q != SETWAY_IDLE)
      active_q <= ACTIVE_W'(ACTIVE_HOLD);
    else if (active_q != '0) active_q <= active_q - 1'b1;
  end

  // the free count is a cycle old and one allocation a cycle can happen meanwhile, so each
  // flag asks for one entry more than what it leaves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_room_q <= 1'b0;
      op_room_q   <= 1'b0;
    end else begin
      flip_room_q <= 32'(wait_free) > FLIP_RESERVE + 1;
      op_room_q   <= 32'(wait_free) > FLIP_RESERVE + 2;
    end
  end

  always_comb begin
    port_room = wait_available;
    if (active_q != '0) port_room &= op_room_q;
    else if (DEVICE_MEM) port_room &= flip_room_q;
  end

  // a set/way operation waiting for its entry does not hold up a flip's operations by line
  assign entry_want = setway_q == SETWAY_ENTRY
                      && (!DEVICE_MEM || source_q != OP_SRC_MAINT || flip_room_q);
  function automatic logic op_wanted(op_src_e source, logic by_setway);
    return (!DEVICE_MEM || source != OP_SRC_MAINT || flip_room_q)
           && (setway_q == SETWAY_IDLE || (!entry_want && !by_setway));
  endfunction

  assign op_want = head_valid && op_wanted(head.source, head.by_setway);

  // the op and the port take the wait buffer's one allocation in turns while both want it. an
  // op takes its entry only with no port request queued for s0, since it goes ahead of them
  // there and the line order is the order of allocation. the op's turn comes after any cycle
  // in which the port offered, taken or not, because the port may be kept out of the reserve
  assign room = count_q < 2'(QUEUE);
  assign want_alloc = enable && wait_available && room && (entry_want || op_want);
  assign claim = want_alloc && !port_queued && (turn_q || !port_valid);
  assign port_block = want_alloc && turn_q;

  // the claim without the free entry search, for the prefetch intake, which holds its own
  // registered count of free entries
  assign claim_unless_full = enable && room && (entry_want || op_want) && !port_queued
                             && (turn_q || !port_valid);

  assign head_ready = claim && !entry_want;
  assign accept = head_valid && head_ready;
  assign entry_alloc = claim && entry_want;

  assign alloc_valid = (accept && !head.by_setway) || entry_alloc;
  assign alloc_op = accept ? line_op_code(head.kind) : code_q;
  assign alloc_line = accept ? head.line : found_q;
  assign alloc_source = accept ? head.source : source_q;

  always_ff @(posedge clk) begin
    if (!rst_n) turn_q <= 1'b0;
    else if (claim) turn_q <= 1'b0;
    else if (want_alloc && port_valid) turn_q <= 1'b1;
  end

  // queue of operations by line
  assign offer_setway = setway_q == SETWAY_READY;
  assign push = alloc_valid;
  assign pop = s0_take && !offer_setway;

  always_ff @(posedge clk) begin
    if (!rst_n) count_q <= '0;
    else count_q <= count_q + 2'(push) - 2'(pop);
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      line_q[0]  <= line_q[1];
      index_q[0] <= index_q[1];
    end
    if (push) begin
      line_q[count_q-2'(pop)]  <= alloc_line;
      index_q[count_q-2'(pop)] <= wait_index;
    end
  end

  // set/way operation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setway_q <= SETWAY_IDLE;
    end else begin
      unique case (setway_q)
        SETWAY_IDLE: if (accept && head.by_setway) setway_q <= SETWAY_READY;
        SETWAY_READY: if (s0_take) setway_q <= SETWAY_FLIGHT;
        SETWAY_FLIGHT: begin
          if (setway_found) setway_q <= SETWAY_ENTRY;
          else if (setway_retry) setway_q <= SETWAY_READY;
          else if (setway_finish) setway_q <= SETWAY_IDLE;
        end
        SETWAY_ENTRY: if (entry_alloc) setway_q <= SETWAY_IDLE;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept && head.by_setway) begin
      code_q   <= line_op_code(head.kind);
      source_q <= head.source;
      set_q    <= head.set[SET_W-1:0];
      way_q    <= head.way;
    end
    if (setway_q == SETWAY_FLIGHT && setway_found) found_q <= setway_line;
  end

  // the op offered to s0: a set/way op carries its set in the line and its way in scrub_way,
  // and goes ahead of the queue
  always_comb begin
    s0_op = '0;
    if (offer_setway) begin
      s0_op.kind = OP_SETWAY;
      s0_op.req.op = code_q;
      s0_op.req.port = PORT_IDX_W'(source_q);
      s0_op.req.line = (LINE_ADDR_W'(set_q) << BANK_W) | LINE_ADDR_W'(BANK_INDEX);
      s0_op.scrub_way = way_q;
    end else begin
      s0_op.kind = OP_PORT;
      s0_op.source = SRC_FRESH;
      s0_op.wait_index = index_q[0];
      s0_op.req = line_only(line_q[0]);
    end
  end

  assign s0_valid = offer_setway || count_q != '0;

  // done pulses, one a cycle
  assign done_in_valid = {ack_done_valid, s6_done_valid};
  assign done_in = {ack_done, s6_done};

  sea_bank_merge_fifo #(
      .T     (op_done_t),
      .DEPTH (OP_DONE_DEPTH),
      .INPUTS(2)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_in_valid),
      .in_data  (done_in),
      .out_valid(op.done),
      .out_ready(1'b1),
      .out_data (done_head),
      .count    (done_count)
  );

  assign op.done_source = done_head.source;
  assign op.done_error  = done_head.error;

endmodule
