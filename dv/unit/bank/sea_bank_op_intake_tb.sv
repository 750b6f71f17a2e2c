// the operation arbiter in front of the bank's own operation intake (sea_bank_ops), with wait
// entries always free, so that every maintenance operation in the intake's registers can leave
// them. the maintenance sequencer offers back to back, and the flip contexts do so in every other
// window. between two maintenance operations taken by the bank, at most FLIP_RUN flip operations
// are taken while a maintenance operation waits at the arbiter or in the intake's registers
module sea_bank_op_intake_tb;
  import sea_pkg::*;
  import sea_bank_pkg::*;

  localparam int unsigned INPUTS = 3;
  localparam int unsigned FLIP_RUN = 4;
  localparam int unsigned WAITS = 16;
  localparam int unsigned OPS_EACH = 1500;
  localparam int unsigned WINDOW = 1000;
  localparam int unsigned LIMIT = 100000;
  localparam int unsigned FREE_W = $clog2(WAITS + 1);
  localparam logic [INPUTS-1:0] MAINT_INPUT = INPUTS'(1) << OP_SRC_MAINT;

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

  // intake side
  logic                                   port_valid;
  logic                                   port_queued;
  logic                                   claim;
  logic                                   claim_unless_full;
  logic                                   port_room;
  logic                                   port_block;
  logic                                   alloc_valid;
  req_op_e                                alloc_op;
  logic     [            LINE_ADDR_W-1:0] alloc_line;
  op_src_e                                alloc_source;
  logic                                   s0_valid;
  pipe_op_t                               s0_op;
  logic                                   s0_take;
  logic                                   done_valid;
  op_done_t                               done;
  logic     [$clog2(OP_DONE_DEPTH+1)-1:0] done_count;
  logic     [             WAIT_IDX_W-1:0] wait_index;

  sea_bank_ops #(
      .BANK_INDEX(0),
      .BANKS     (4),
      .SETS      (256),
      .DEVICE_MEM(1'b1),
      .WAITS     (WAITS)
  ) u_ops (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (1'b1),
      .op               (bank_if),
      .wait_available   (1'b1),
      .wait_free        (FREE_W'(WAITS)),
      .wait_index       (wait_index),
      .port_valid       (port_valid),
      .port_queued      (port_queued),
      .claim            (claim),
      .claim_unless_full(claim_unless_full),
      .port_room        (port_room),
      .port_block       (port_block),
      .alloc_valid      (alloc_valid),
      .alloc_op         (alloc_op),
      .alloc_line       (alloc_line),
      .alloc_source     (alloc_source),
      .s0_valid         (s0_valid),
      .s0_op            (s0_op),
      .s0_take          (s0_take),
      .setway_found     (1'b0),
      .setway_line      ('0),
      .setway_retry     (1'b0),
      .setway_finish    (1'b0),
      .s6_done_valid    (done_valid),
      .s6_done          (done),
      .ack_done_valid   (1'b0),
      .ack_done         ('0),
      .done_count       (done_count)
  );

  // sequencers
  logic [INPUTS-1:0] offer_valid;
  line_op_t offer[INPUTS];
  logic [INPUTS-1:0] offer_ready;
  logic [INPUTS-1:0] done_seen;
  logic [INPUTS-1:0] taken_now;
  int unsigned issued[INPUTS];
  int unsigned taken[INPUTS];
  int unsigned dones[INPUTS];

  for (genvar i = 0; i < INPUTS; i++) begin : g_seq
    assign seq_if[i].valid = offer_valid[i];
    assign seq_if[i].op = offer[i];
    assign offer_ready[i] = seq_if[i].ready;
    assign done_seen[i] = seq_if[i].done;
  end

  // the operations from allocation to s0, then to their done pulse
  typedef struct {
    op_src_e source;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned due;
  } pending_t;
  pending_t allocated[$];
  pending_t performed[$];
  pending_t intake[$];

  // the measure
  int unsigned in_intake;
  int unsigned passed;
  int unsigned worst_passed;
  int unsigned turns;
  int unsigned behind_intake;
  logic maint_pending;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic line_op_t make_op(int unsigned source, int unsigned serial);
    line_op_t op;
    op = '0;
    op.kind = maint_op_e'(1 + (serial % 3));
    op.line = LINE_ADDR_W'(source * 65536 + serial);
    op.source = op_src_e'(source);
    return op;
  endfunction

  task automatic error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  initial begin
    int unsigned seed;
    logic back_to_back;
    logic flip_take;
    logic maint_take;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    offer_valid = '0;
    taken_now = '0;
    port_valid = 1'b0;
    port_queued = 1'b0;
    s0_take = 1'b0;
    done_valid = 1'b0;
    done = '0;
    wait_index = '0;
    for (int i = 0; i < INPUTS; i++) begin
      offer[i]  = '0;
      issued[i] = 0;
      taken[i]  = 0;
      dones[i]  = 0;
    end
    in_intake = 0;
    passed = 0;
    worst_passed = 0;
    turns = 0;
    behind_intake = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < LIMIT) begin
      @(negedge clk);
      cycle++;

      // offers taken at the last edge go; maintenance offers back to back, the flips in every
      // other window
      offer_valid &= ~taken_now;
      back_to_back = (cycle / WINDOW) % 2 == 1;
      for (int i = 0; i < INPUTS; i++) begin
        if (!offer_valid[i] && issued[i] < OPS_EACH
            && (i == OP_SRC_MAINT || back_to_back || $urandom_range(
                99
            ) < 40)) begin
          offer_valid[i] = 1'b1;
          offer[i] = make_op(i, issued[i]);
          issued[i]++;
        end
      end

      // port traffic competes for the allocation, and s0 takes the queue at random
      port_valid = $urandom_range(99) < 50;
      port_queued = $urandom_range(99) < 30;
      s0_take = s0_valid && $urandom_range(99) < 60;
      done_valid = 1'b0;
      foreach (performed[p]) begin
        if (performed[p].due <= cycle) begin
          done_valid  = 1'b1;
          done.source = performed[p].source;
          done.error  = 1'b0;
          performed.delete(p);
          break;
        end
      end

      #1;
      // with every wait entry free the intake allocates in the order it took the operations
      maint_pending = offer_valid[OP_SRC_MAINT] || in_intake != 0;
      if (alloc_valid) begin
        if (intake.size() == 0) begin
          error($sformatf("allocation of source %0d with none in the intake", alloc_source));
        end else begin
          if (intake[0].source != alloc_source || intake[0].line != alloc_line) begin
            error($sformatf(
                  "line %h of source %0d allocated ahead of line %h of source %0d",
                  alloc_line,
                  alloc_source,
                  intake[0].line,
                  intake[0].source
                  ));
          end
          allocated.push_back(intake.pop_front());
          if (alloc_source == OP_SRC_MAINT) in_intake--;
        end
      end
      if (s0_take) begin
        if (allocated.size() == 0) begin
          error("s0 took an operation never allocated");
        end else begin
          pending_t entry;
          entry = allocated.pop_front();
          if (s0_op.req.line != entry.line) error("s0 offered another line than the oldest");
          entry.due = cycle + $urandom_range(20, 2);
          performed.push_back(entry);
        end
      end

      // flips taken while maintenance waits, at the arbiter or in the registers, since the bank
      // last took a maintenance operation
      flip_take  = bank_if.valid && bank_if.ready && bank_if.op.source != OP_SRC_MAINT;
      maint_take = bank_if.valid && bank_if.ready && bank_if.op.source == OP_SRC_MAINT;
      if (flip_take && maint_pending) begin
        passed++;
        if (in_intake != 0) behind_intake++;
        if (passed > worst_passed) worst_passed = passed;
        if (passed == FLIP_RUN + 1) begin
          error($sformatf("%0d flip operations taken while maintenance waited", passed));
        end
      end
      if (maint_take) begin
        if ((offer_valid & ~MAINT_INPUT) != '0) turns++;
        passed = 0;
      end

      for (int i = 0; i < INPUTS; i++) begin
        if (offer_ready[i] && !offer_valid[i]) error("ready to a sequencer without an offer");
        if (offer_ready[i] && bank_if.op != offer[i]) error("bank took another operation");
        if (done_seen[i]) dones[i]++;
        if (offer_valid[i] && offer_ready[i]) begin
          pending_t entry;
          entry.source = op_src_e'(i);
          entry.line = offer[i].line;
          entry.due = 0;
          intake.push_back(entry);
          if (i == OP_SRC_MAINT) in_intake++;
          taken[i]++;
          taken_now[i] = 1'b1;
        end else begin
          taken_now[i] = 1'b0;
        end
      end
      if (alloc_valid) wait_index = wait_index + 1'b1;

      if (intake.size() == 0 && allocated.size() == 0 && performed.size() == 0 && !done_valid
          && done_count == 0 && (offer_valid & ~taken_now) == '0) begin
        int unsigned all;
        all = 0;
        for (int i = 0; i < INPUTS; i++) all += (issued[i] == OPS_EACH) ? 1 : 0;
        if (all == INPUTS) break;
      end
    end

    repeat (4) @(negedge clk);
    for (int i = 0; i < INPUTS; i++) begin
      if (taken[i] != OPS_EACH || dones[i] != OPS_EACH) begin
        error($sformatf("input %0d: %0d of %0d taken, %0d done", i, taken[i], OPS_EACH, dones[i]));
      end
    end
    if (turns == 0) error("maintenance never took its turn against waiting flips");
    if (behind_intake == 0) error("no flip operation was taken behind maintenance in the intake");
    $display("INFO %0d cycles, at most %0d flips taken while maintenance waited, %0d turns", cycle,
             worst_passed, turns);
    $display("INFO %0d flips taken while maintenance was in the intake", behind_intake);
    if (errors == 0) $display("RESULT op_intake PASS");
    else $display("RESULT op_intake FAIL (%0d errors)", errors);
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
