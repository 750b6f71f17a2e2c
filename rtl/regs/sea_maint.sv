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

  // register offsets from MAINT_CMD and fields
  localparam int unsigned OFFSET_W = 3;
  localparam logic [OFFSET_W-1:0] CMD = 3'd0;
  localparam logic [OFFSET_W-1:0] ADDR_LO = 3'd1;
  localparam logic [OFFSET_W-1:0] ADDR_HI = 3'd2;
  localparam logic [OFFSET_W-1:0] LINES = 3'd3;
  localparam logic [OFFSET_W-1:0] SETWAY = 3'd4;
  localparam int unsigned OP_W = 2;
  localparam int unsigned SETWAY_BIT = 4;
  localparam int unsigned GO = 31;
  localparam int unsigned ADDR_LO_W = APB_DATA_W - LINE_OFF_W;
  localparam int unsigned ADDR_HI_W = LINE_ADDR_W - ADDR_LO_W;
  localparam int unsigned WAY_LSB = 16;
  localparam int unsigned BANK_LSB = 24;
  localparam int unsigned LINES_MAX = 1 << 24;
  localparam int unsigned SETS = sets_per_bank(CAPACITY, WAYS, BANKS);
  localparam int unsigned BANK_SHIFT = $clog2(BANKS);
  localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned DONE_SUM_W = $clog2(BANKS + 1);
  localparam logic [LINE_ADDR_W-1:0] BANK_MASK = LINE_ADDR_W'(BANKS - 1);
  localparam int unsigned PAGE_LINE_W = PAGE_OFF_W - LINE_OFF_W;

  maint_op_e                                    cmd_op;
  logic                                         cmd_setway;
  logic      [LINE_ADDR_W-1:0]                  cmd_line;
  logic      [    LINES_W-1:0]                  cmd_lines;
  logic      [  SET_IDX_W-1:0]                  cmd_set;
  logic      [  WAY_IDX_W-1:0]                  cmd_way;
  logic      [ BANK_IDX_W-1:0]                  cmd_bank;
  logic                                         go;
  maint_op_e                                    go_op;
  logic                                         go_setway;

  logic                                         busy;
  maint_op_e                                    op;
  logic                                         by_setway;
  logic      [  SET_IDX_W-1:0]                  set;
  logic      [  WAY_IDX_W-1:0]                  way;

  logic                                         legal;
  logic      [  LINE_ADDR_W:0]                  range_end;
  logic                                         in_host;
  logic                                         in_device;
  logic                                         range_inside;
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
  logic      [      BANKS-1:0][LINE_ADDR_W-1:0] next_line;
  logic      [    LINES_W-1:0]                  remaining    [BANKS];

  logic      [    LINES_W-1:0]                  outstanding;
  logic      [ DONE_SUM_W-1:0]                  taken_sum;
  logic      [ DONE_SUM_W-1:0]                  done_sum;
  logic                                         all_issued;
  logic                                         finish;

  // command registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_op     <= MAINT_NONE;
      cmd_setway <= 1'b0;
      cmd_line   <= '0;
      cmd_lines  <= '0;
      cmd_set    <= '0;
      cmd_way    <= '0;
      cmd_bank   <= '0;
    end else if (regs.write) begin
      unique case (regs.offset)
        CMD: begin
          cmd_op     <= go_op;
          cmd_setway <= go_setway;
        end
        ADDR_LO: cmd_line[ADDR_LO_W-1:0] <= regs.data[APB_DATA_W-1:LINE_OFF_W];
        ADDR_HI: cmd_line[LINE_ADDR_W-1:ADDR_LO_W] <= regs.data[ADDR_HI_W-1:0];
        LINES:   cmd_lines <= regs.data[LINES_W-1:0];
        SETWAY: begin
          cmd_set  <= regs.data[SET_IDX_W-1:0];
          cmd_way  <= regs.data[WAY_LSB+:WAY_IDX_W];
          cmd_bank <= regs.data[BANK_LSB+:BANK_IDX_W];
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    regs.read_data = '0;
    unique case (regs.offset)
      CMD: begin
        regs.read_data[OP_W-1:0]   = cmd_op;
        regs.read_data[SETWAY_BIT] = cmd_setway;
      end
      ADDR_LO: regs.read_data = {cmd_line[ADDR_LO_W-1:0], LINE_OFF_W'(0)};
      ADDR_HI: regs.read_data = APB_DATA_W'(cmd_line[LINE_ADDR_W-1:ADDR_LO_W]);
      LINES:   regs.read_data = APB_DATA_W'(cmd_lines);
      SETWAY: begin
        regs.read_data[SET_IDX_W-1:0]        = cmd_set;
        regs.read_data[WAY_LSB+:WAY_IDX_W]   = cmd_way;
        regs.read_data[BANK_LSB+:BANK_IDX_W] = cmd_bank;
      end
      default: ;
    endcase
  end

  // the command carries the operation being written and the other registers as they stand;
  // GO reads 0, so it is set in the written image only where its byte strobe was
  assign go        = regs.write && (regs.offset == CMD) && regs.data[GO];
  assign go_op     = maint_op_e'(regs.data[OP_W-1:0]);
  assign go_setway = regs.data[SETWAY_BIT];

  // range against the windows
  always_comb begin
    range_end = {1'b0, cmd_line} + (LINE_ADDR_W + 1)'(cmd_lines);
    in_host = (cmd_line[LINE_ADDR_W-1:PAGE_LINE_W] >= regs.host_window.base)
        && (range_end <= {1'b0, regs.host_window.limit, PAGE_LINE_W'(0)});
    in_device = (cmd_line[LINE_ADDR_W-1:PAGE_LINE_W] >= regs.dev_window.base)
        && (range_end <= {1'b0, regs.dev_window.limit, PAGE_LINE_W'(0)});
  end

  // the flag is registered to keep the window compares off the GO path. it is current at GO,
  // because an APB transfer has a setup cycle between the write of a register and the GO of the
  // next transfer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      range_inside <= 1'b0;
    end else begin
      range_inside <= in_host || in_device;
    end
  end

  // command checks
  always_comb begin
    legal = (go_op != MAINT_NONE);
    if (go_setway) begin
      legal &= (32'(cmd_set) < SETS) && (32'(cmd_way) < WAYS) && (32'(cmd_bank) < BANKS);
    end else begin
      legal &= (cmd_lines != '0) && (32'(cmd_lines) <= LINES_MAX) && range_inside;
    end
  end

  assign accept = go && !busy && legal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.refused <= 1'b0;
    end else begin
      regs.refused <= go && !accept;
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
      op        <= go_op;
      by_setway <= go_setway;
      set       <= cmd_set;
      way       <= cmd_way;
    end
  end

  // first line of each bank: its own line in the start round, or in the next round when it
  // falls before the start
  assign start_round  = cmd_line & ~BANK_MASK;
  assign next_round   = start_round + LINE_ADDR_W'(BANKS);
  assign start_bank   = BANK_SEL_W'(cmd_line & BANK_MASK);
  assign before_start = BANKS'((1 << start_bank) - 1);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam logic [LINE_ADDR_W-1:0] BANK_LINE = LINE_ADDR_W'(b);

    logic [BANK_SEL_W-1:0] lead;
    logic [   LINES_W-1:0] range_count;
    logic                  setway_target;

    // lines of the range that fall in this bank, the first one lead lines after the start
    assign lead = BANK_SEL_W'(b) - start_bank;
    assign range_count = LINES_W'((cmd_lines + LINES_W'(BANKS - 1) - LINES_W'(lead)) >> BANK_SHIFT);
    assign setway_target = (32'(cmd_bank) == b);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        remaining[b] <= '0;
        next_line[b] <= '0;
      end else if (accept) begin
        if (go_setway) begin
          remaining[b] <= LINES_W'(setway_target);
          next_line[b] <= '0;
        end else begin
          remaining[b] <= range_count;
          next_line[b] <= (before_start[b] ? next_round : start_round) | BANK_LINE;
        end
      end else begin
        if (load[b]) begin
          remaining[b] <= remaining[b] - 1'b1;
        end
        if (slot_taken[b]) begin
          next_line[b] <= next_line[b] + LINE_ADDR_W'(BANKS);
        end
      end
    end

    assign has_lines[b]    = (remaining[b] != '0);
    assign slot_taken[b]   = slot_valid[b] && bank_op[b].ready;
    assign slot_free[b]    = !slot_valid[b] || bank_op[b].ready;
    assign load_request[b] = busy && has_lines[b] && slot_free[b];

    // the offer shows next_line, which moves on only when the bank takes it
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_valid[b] <= 1'b0;
      end else if (load[b]) begin
        slot_valid[b] <= 1'b1;
      end else if (slot_taken[b]) begin
        slot_valid[b] <= 1'b0;
      end
    end

    assign bank_op[b].valid        = slot_valid[b];
    assign bank_op[b].op.kind      = op;
    assign bank_op[b].op.by_setway = by_setway;
    assign bank_op[b].op.line      = next_line[b];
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
