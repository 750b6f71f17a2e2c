// maintenance command outcome from the interface specification, section Maintenance
class sea_maint_cmd;
  maint_op_e op;
  bit by_setway;
  logic [LINE_ADDR_W-1:0] line;
  int unsigned lines;
  int unsigned set;
  int unsigned way;
  int unsigned bank;

  function string image();
    return by_setway ? $sformatf("op %0d set %0d way %0d bank %0d", op, set, way, bank) :
        $sformatf("op %0d range 0x%0h + %0d lines", op, line, lines);
  endfunction
endclass

class sea_maint_model;
  int unsigned sets;
  int unsigned ways;
  int unsigned banks;
  bit device_mem;
  // windows in pages as last written, base inclusive, limit exclusive
  longint unsigned host_base;
  longint unsigned host_limit;
  longint unsigned dev_base;
  longint unsigned dev_limit;

  function new(int unsigned capacity, int unsigned ways, int unsigned banks, bit device_mem);
    this.ways       = ways;
    this.banks      = banks;
    this.sets       = capacity / 64 / ways / banks;
    this.device_mem = device_mem;
  endfunction

  // every line of the range in one window; lines are 42 bits, so no sum below overflows
  function bit in_window(sea_maint_cmd cmd, longint unsigned base, longint unsigned limit);
    longint unsigned first;
    longint unsigned last;
    first = longint'(cmd.line);
    last  = first + longint'(cmd.lines) - 1;
    return (first >> 6) >= base && (last >> 6) < limit;
  endfunction

  // refused: while one runs, operation 0, range of 0 or more than 2^24 lines, a range not all in
  // the host window or all in the device window (D build), set, way or bank beyond the build
  function bit refused(sea_maint_cmd cmd, bit busy);
    if (busy || cmd.op == MAINT_NONE) return 1'b1;
    if (cmd.by_setway) return cmd.set >= sets || cmd.way >= ways || cmd.bank >= banks;
    if (cmd.lines == 0 || cmd.lines > (1 << 24)) return 1'b1;
    return !(in_window(cmd, host_base, host_limit) ||
             (device_mem && in_window(cmd, dev_base, dev_limit)));
  endfunction

  // line operations each bank must receive, bank = low line-address bits
  function void expected(sea_maint_cmd cmd, ref line_op_t per_bank[MAX_BANKS][$]);
    line_op_t op;
    for (int b = 0; b < MAX_BANKS; b++) per_bank[b].delete();
    op = '0;
    op.kind = cmd.op;
    op.source = OP_SRC_MAINT;
    if (cmd.by_setway) begin
      op.by_setway = 1'b1;
      op.set = SET_IDX_W'(cmd.set);
      op.way = WAY_IDX_W'(cmd.way);
      per_bank[cmd.bank].push_back(op);
      return;
    end
    for (int unsigned i = 0; i < cmd.lines; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = cmd.line + LINE_ADDR_W'(i);
      op.line = line;
      per_bank[int'(line%LINE_ADDR_W'(banks))].push_back(op);
    end
  endfunction
endclass
