module sea_maint
  import sea_pkg::*;
#(
    parameter int unsigned CAPACITY = 512 * 1024,
    parameter int unsigned WAYS     = 8,
    parameter int unsigned BANKS    = 4
) (
    input logic clk,
    input logic rst_n,

    sea_regs_maint_if.maint regs,
    sea_bank_op_if.seq      bank_op[BANKS]
);

  localparam int unsigned LINES_W = 25;
  localparam int unsigned LINES_MAX = 1 << 24;
  localparam int unsigned SETS = sets_per_bank(CAPACITY, WAYS, BANKS);
  localparam int unsigned BANK_SHIFT = $clog2(BANKS);
  localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned DONE_SUM_W = $clog2(BANKS + 1);
  localparam logic [LINE_ADDR_W-1:0] BANK_MASK = LINE_ADDR_W'(BANKS - 1);

  logic                                         busy;
  maint_op_e                                    op;
  logic                                         by_setway;
  logic      [  SET_IDX_W-1:0]                  set;
  logic      [  WAY_IDX_W-1:0]                  way;

  logic                                         legal;
  logic                                         accept;
  logic      [LINE_ADDR_W-1:0]                  start_round;
  logic      [LINE_ADDR_W-1:0]                  next_round;
  logic      [ BANK_SEL_W-1:0]                  start_bank;
  logic      [      BANKS-1:0]                  before_start;

  logic      [      BANKS-1:0]                  has_lines;
  logic      [      BANKS-1:0]                  slot_valid;
  logic      [      BANKS-1:0]                  slot_taken;
  logic      [      BANKS-1:0]                  slot_free;
  logic      [      BANKS-1:0]                  load_request;
  logic      [      BANKS-1:0]                  load;
  // the one-hot grant is all the slots need
  // verilator lint_off UNUSEDSIGNAL
  logic      [ BANK_SEL_W-1:0]                  load_index;
  logic                                         load_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic      [      BANKS-1:0]                  done_pulse;
  logic      [LINE_ADDR_W-1:0]                  next_line    [BANKS];
  logic      [    LINES_W-1:0]                  remaining    [BANKS];

  logic      [      BANKS-1:0][LINE_ADDR_W-1:0] slot_line;
  logic      [    LINES_W-1:0]                  outstanding;
  logic      [ DONE_SUM_W-1:0]                  taken_sum;
  logic      [ DONE_SUM_W-1:0]                  done_sum;
  logic                                         all_issued;
  logic                                         finish;

  // command checks
  always_comb begin
    legal = (regs.op != MAINT_NONE);
    if (regs.by_setway) begin
      legal &= (32'(regs.set) < SETS) && (32'(regs.way) < WAYS) && (32'(regs.bank) < BANKS);
    end else begin
      legal &= (regs.lines != '0) && (32'(regs.lines) <= LINES_MAX);
    end
  end

  assign accept = regs.start && !busy && legal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.refused <= 1'b0;
    end else begin
      regs.refused <= regs.start && !accept;
    end
  end

  // command held for the whole run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op        <= MAINT_NONE;
      by_setway <= 1'b0;
      set       <= '0;
      way       <= '0;
    end else if (accept) begin
      op        <= regs.op;
      by_setway <= regs.by_setway;
      set       <= regs.set;
      way       <= regs.way;
    end
  end

  // first line of each bank: its own line in the start round, or in the next round when it
  // falls before the start
  assign start_round  = regs.line & ~BANK_MASK;
  assign next_round   = start_round + LINE_ADDR_W'(BANKS);
  assign start_bank   = BANK_SEL_W'(regs.line & BANK_MASK);
  assign before_start = BANKS'((1 << start_bank) - 1);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam logic [LINE_ADDR_W-1:0] BANK_LINE = LINE_ADDR_W'(b);

    logic [BANK_SEL_W-1:0] offset;
    logic [   LINES_W-1:0] range_count;
    logic                  setway_target;

    // lines of the range that fall in this bank
    assign offset = BANK_SEL_W'(b) - start_bank;
    assign range_count = LINES_W'((regs.lines + LINES_W'(BANKS - 1) - LINES_W'(offset)) >>
                                  BANK_SHIFT);
    assign setway_target = (32'(regs.bank) == b);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        remaining[b] <= '0;
        next_line[b] <= '0;
      end else if (accept) begin
        if (regs.by_setway) begin
          remaining[b] <= LINES_W'(setway_target);
          next_line[b] <= '0;
        end else begin
          remaining[b] <= range_count;
          next_line[b] <= (before_start[b] ? next_round : start_round) | BANK_LINE;
        end
      end else if (load[b]) begin
        remaining[b] <= remaining[b] - 1'b1;
        next_line[b] <= next_line[b] + LINE_ADDR_W'(BANKS);
      end
    end

    assign has_lines[b]    = (remaining[b] != '0);
    assign slot_taken[b]   = slot_valid[b] && bank_op[b].ready;
    assign slot_free[b]    = !slot_valid[b] || bank_op[b].ready;
    assign load_request[b] = busy && has_lines[b] && slot_free[b];

    // offered operation, held until the bank takes it
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_valid[b] <= 1'b0;
        slot_line[b]  <= '0;
      end else if (load[b]) begin
        slot_valid[b] <= 1'b1;
        slot_line[b]  <= next_line[b];
      end else if (slot_taken[b]) begin
        slot_valid[b] <= 1'b0;
      end
    end

    assign bank_op[b].valid        = slot_valid[b];
    assign bank_op[b].op.kind      = op;
    assign bank_op[b].op.by_setway = by_setway;
    assign bank_op[b].op.line      = slot_line[b];
    assign bank_op[b].op.set       = set;
    assign bank_op[b].op.way       = way;
    assign bank_op[b].op.source    = OP_SRC_MAINT;

    assign done_pulse[b]           = bank_op[b].done && (bank_op[b].done_source == OP_SRC_MAINT);
  end

  // one line a cycle, round robin over the banks that can take one
  sea_rr_arb #(
      .N(BANKS)
  ) u_load_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (load_request),
      .advance    (1'b1),
      .grant      (load),
      .grant_index(load_index),
      .grant_valid(load_valid)
  );

  // operations issued and not yet done
  always_comb begin
    taken_sum = '0;
    done_sum  = '0;
    for (int b = 0; b < BANKS; b++) begin
      taken_sum += DONE_SUM_W'(slot_taken[b]);
      done_sum += DONE_SUM_W'(done_pulse[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + LINES_W'(taken_sum) - LINES_W'(done_sum);
    end
  end

  // completion once every line is issued and done
  assign all_issued = (has_lines == '0) && (slot_valid == '0);
  assign finish     = busy && all_issued && (outstanding == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      regs.done <= 1'b0;
    end else begin
      busy      <= accept || (busy && !finish);
      regs.done <= finish;
    end
  end

  assign regs.busy = busy;

endmodule
