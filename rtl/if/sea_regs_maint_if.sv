// register block to maintenance sequencer: the command on a GO write, busy and the outcome
interface sea_regs_maint_if;
  import sea_pkg::*;

  localparam int unsigned LINES_W = 25;

  // a group whose unit is not connected yet is left unread at the top
  // verilator lint_off UNUSEDSIGNAL
  logic                        start;
  maint_op_e                   op;
  logic                        by_setway;
  logic      [LINE_ADDR_W-1:0] line;
  logic      [    LINES_W-1:0] lines;
  logic      [  SET_IDX_W-1:0] set;
  logic      [  WAY_IDX_W-1:0] way;
  logic      [ BANK_IDX_W-1:0] bank;

  logic                        busy;
  logic                        done;
  logic                        refused;

  // verilator lint_on UNUSEDSIGNAL

  modport regs(
      output start,
      output op,
      output by_setway,
      output line,
      output lines,
      output set,
      output way,
      output bank,
      input busy,
      input done,
      input refused
  );
  modport maint(
      input start,
      input op,
      input by_setway,
      input line,
      input lines,
      input set,
      input way,
      input bank,
      output busy,
      output done,
      output refused
  );
endinterface
