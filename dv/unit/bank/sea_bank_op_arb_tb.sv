// three sequencers into one bank through sea_bank_op_arb: each sequencer offers numbered
// operations of its own source and holds each until taken; the bank takes them at random, states
// its room for maintenance at random, and answers each with a done pulse of its source some
// cycles later. every offer at the bank is held until taken, a new offer is a flip's while one
// waits unless FLIP_RUN flips have been taken since the last maintenance operation, maintenance
// is offered only with room and never passed by more than FLIP_RUN new flip offers while it had
// room, and the two flip contexts take turns. in every other window of 2,000 cycles the flip
// contexts offer back to back
module sea_bank_op_arb_tb;
  import sea_pkg::*;

  localparam int unsigned INPUTS = 3;
  localparam int unsigned OPS_EACH = 1200;
  localparam int unsigned FLIP_RUN = 4;
  localparam int unsigned WINDOW = 2000;

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned cycle;

  sea_bank_op_if seq_if[INPUTS] ();
  sea_bank_op_if bank_if ();

  sea_bank_op_arb #(
      .INPUTS  (INPUTS),
      .FLIP_RUN(FLIP_RUN)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .seq  (seq_if),
      .bank (bank_if)
  );

  // sequencer side
  logic [INPUTS-1:0] offer_valid;
  line_op_t offer[INPUTS];
  logic [INPUTS-1:0] offer_ready;
  logic [INPUTS-1:0] done_seen;
  logic [INPUTS-1:0] taken_now;
  int unsigned issued[INPUTS];
  int unsigned taken[INPUTS];
  int unsigned dones[INPUTS];
  int unsigned waited[INPUTS];
  int unsigned worst_wait;
  logic bank_held;
  line_op_t bank_held_op;
  logic back_to_back;
  logic maint_waiting;
  logic flip_offered;
  int unsigned counted;
  int unsigned passed;
  int unsigned worst_passed;
  int unsigned maint_turns;

  for (genvar i = 0; i < INPUTS; i++) begin : g_seq
    assign seq_if[i].valid = offer_valid[i];
    assign seq_if[i].op = offer[i];
    assign offer_ready[i] = seq_if[i].ready;
    assign done_seen[i] = seq_if[i].done;
  end

  // bank side: takes at random, answers after a random delay, in any order
  typedef struct {
    op_src_e source;
    int unsigned due;
  } pending_t;
  pending_t pending[$];
  int unsigned bank_ready_percent;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic line_op_t make_op(int unsigned source, int unsigned serial);
    line_op_t op;
    op = '0;
    op.kind = maint_op_e'(1 + (serial % 3));
    op.line = LINE_ADDR_W'({source, serial});
    op.source = op_src_e'(source);
    return op;
  endfunction

  task automatic error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  initial begin
    int unsigned seed;
    int due_index;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    offer_valid = '0;
    taken_now = '0;
    bank_ready_percent = 60;
    bank_if.ready = 1'b0;
    bank_if.maint_room = 1'b1;
    bank_held = 1'b0;
    bank_held_op = '0;
    bank_if.done = 1'b0;
    bank_if.done_source = OP_SRC_MAINT;
    bank_if.done_error = 1'b0;
    for (int i = 0; i < INPUTS; i++) begin
      offer[i]  = '0;
      issued[i] = 0;
      taken[i]  = 0;
      dones[i]  = 0;
      waited[i] = 0;
    end
    worst_wait = 0;
    counted = 0;
    passed = 0;
    worst_passed = 0;
    maint_turns = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < 200000) begin
      @(negedge clk);
      cycle++;

      // an offer taken at the last edge goes; new offers are held until taken
      offer_valid &= ~taken_now;
      back_to_back = (cycle / WINDOW) % 2 == 1;
      for (int i = 0; i < INPUTS; i++) begin
        if (!offer_valid[i] && issued[i] < OPS_EACH
            && (back_to_back && i != OP_SRC_MAINT || $urandom_range(
                99
            ) < 70)) begin
          offer_valid[i] = 1'b1;
          offer[i] = make_op(i, issued[i]);
          issued[i]++;
          waited[i] = 0;
        end
      end
      bank_if.ready = $urandom_range(99) < bank_ready_percent;
      // the room is the bank's state; a maintenance offer can only be taken, so the room that
      // allowed it stays until then
      if (!(bank_held && bank_held_op.source == OP_SRC_MAINT)) begin
        bank_if.maint_room = $urandom_range(99) < (back_to_back ? 90 : 50);
      end

      // one done a cycle, the earliest due
      due_index = -1;
      foreach (pending[p]) begin
        if (pending[p].due <= cycle && due_index < 0) due_index = p;
      end
      bank_if.done = due_index >= 0;
      bank_if.done_source = due_index >= 0 ? pending[due_index].source :
          op_src_e'($urandom_range(2));
      bank_if.done_error = $urandom_range(1);
      if (due_index >= 0) pending.delete(due_index);

      #1;
      taken_now = '0;
      // the bank sees the offer of one valid sequencer; maintenance alone waits for room
      if (bank_if.valid != ((offer_valid & ~(INPUTS'(1) << OP_SRC_MAINT)) != '0 || bank_held
                            || (offer_valid[OP_SRC_MAINT] && bank_if.maint_room))) begin
        error("bank valid differs from the offers");
      end
      if ((offer_ready & ~offer_valid) != '0) error("ready to a sequencer without an offer");
      if ($countones(offer_ready) > 1) error("two sequencers see ready in one cycle");
      if (bank_if.valid && bank_if.ready && offer_ready == '0)
        error("bank took an offer no one gave");
      for (int i = 0; i < INPUTS; i++) begin
        if (offer_ready[i] && !(bank_if.valid && bank_if.ready)) error("ready without a take");
        if (offer_ready[i] && bank_if.op != offer[i]) begin
          error($sformatf("input %0d taken with another input's operation", i));
        end
        if (done_seen[i] != (bank_if.done && bank_if.done_source == op_src_e'(i))) begin
          error($sformatf(
                "done pulse of source %0d routed wrongly to input %0d", bank_if.done_source, i));
        end
        if (done_seen[i]) dones[i]++;
        if (dones[i] > taken[i]) error($sformatf("input %0d got more dones than takes", i));
      end
      // an offer not taken stays, unchanged; a new offer is a flip's while any waits
      if (bank_held && !bank_if.valid) error("bank offer withdrawn before it was taken");
      if (bank_held && bank_if.valid && bank_if.op != bank_held_op) begin
        error("bank offer changed before it was taken");
      end
      // flips first, until FLIP_RUN of them have been taken since the last maintenance
      // operation
      flip_offered  = (offer_valid & ~(INPUTS'(1) << OP_SRC_MAINT)) != '0;
      maint_waiting = offer_valid[OP_SRC_MAINT] && bank_if.maint_room;
      if (!bank_held && bank_if.valid && bank_if.op.source == OP_SRC_MAINT && flip_offered
          && counted < FLIP_RUN) begin
        error($sformatf("maintenance offered while a flip operation was offered, after %0d", counted
              ));
      end
      if (!bank_held && bank_if.valid && bank_if.op.source != OP_SRC_MAINT && maint_waiting
          && counted >= FLIP_RUN) begin
        error($sformatf("flip offered after %0d flips were taken ahead of maintenance", counted));
      end
      if (bank_if.valid && bank_if.ready && bank_if.op.source != OP_SRC_MAINT
          && counted < FLIP_RUN) begin
        counted++;
      end
      // the room here changes at random, so a flip offer made without it and held past its
      // return can be taken at a full count; only new offers are bounded
      if (!bank_held && bank_if.valid && bank_if.op.source != OP_SRC_MAINT && maint_waiting) begin
        passed++;
        if (passed > worst_passed) worst_passed = passed;
      end
      if (bank_if.valid && bank_if.ready && bank_if.op.source == OP_SRC_MAINT) begin
        if (flip_offered && !bank_held) maint_turns++;
        counted = 0;
        passed  = 0;
      end
      if (bank_if.valid && bank_if.op.source == OP_SRC_MAINT && !bank_if.maint_room) begin
        error("maintenance offered without room at the bank");
      end
      bank_held = bank_if.valid && !bank_if.ready;
      bank_held_op = bank_if.op;
      for (int i = 0; i < INPUTS; i++) begin
        if (offer_valid[i] && offer_ready[i]) begin
          pending_t entry;
          if (bank_if.op.source != op_src_e'(i)) error("taken operation carries another source");
          entry.source = op_src_e'(i);
          entry.due = cycle + $urandom_range(30, 3);
          pending.push_back(entry);
          taken[i]++;
          taken_now[i] = 1'b1;
        end else if (offer_valid[i] && bank_if.ready && i != OP_SRC_MAINT) begin
          // round robin: a flip offer passed over while the bank takes waits at most for the
          // other flip context, a maintenance offer made before it and a maintenance turn
          waited[i]++;
          if (waited[i] > worst_wait) worst_wait = waited[i];

        end
      end

      if (pending.size() == 0 && (offer_valid & ~taken_now) == '0) begin
        int unsigned all;
        all = 0;
        for (int i = 0; i < INPUTS; i++) all += (issued[i] == OPS_EACH) ? 1 : 0;
        if (all == INPUTS) break;
      end
    end

    for (int i = 0; i < INPUTS; i++) begin
      if (taken[i] != OPS_EACH || dones[i] != OPS_EACH) begin
        error($sformatf("input %0d: %0d of %0d taken, %0d done", i, taken[i], OPS_EACH, dones[i]));
      end
    end
    if (worst_wait > INPUTS) begin
      error($sformatf("an offer was passed over %0d times while the bank took others", worst_wait));
    end
    if (worst_passed > FLIP_RUN) begin
      error($sformatf("maintenance with room was passed by %0d flip offers", worst_passed));
    end
    if (maint_turns == 0) error("maintenance never took its turn against waiting flips");
    $display(
        "INFO %0d cycles, worst wait %0d takes, maintenance passed by at most %0d flips, %0d turns",
        cycle, worst_wait, worst_passed, maint_turns);
    if (errors == 0) $display("RESULT op_arb PASS");
    else $display("RESULT op_arb FAIL (%0d errors)", errors);
    $finish;
  end
endmodule

bind sea_bank_op_arb sea_maint_arb_checker #(
    .INPUTS  (INPUTS),
    .FLIP_RUN(FLIP_RUN)
) u_maint_arb_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .request   (request),
    .grant     (grant),
    .held      (held_q),
    .seq_ready (seq_ready),
    .offer     (offer),
    .bank_valid(bank.valid),
    .bank_ready(bank.ready),
    .bank_op   (bank.op),
    .maint_room(bank.maint_room)
);
