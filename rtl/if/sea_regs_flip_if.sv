// register block to bias unit: software flip command, bias table base, flip status
interface sea_regs_flip_if;
  import sea_pkg::*;

  localparam int unsigned BIAS_BASE_W = ADDR_W - 3;

  // a group whose unit is not connected yet is left unread at the top
  // verilator lint_off UNUSEDSIGNAL
  logic                   start;
  logic                   target;
  logic [     PAGE_W-1:0] page;
  logic [BIAS_BASE_W-1:0] bias_base;
  // a write to BIAS_BASE or DEV window registers, which empties the bias cache
  logic                   config_write;

  logic                   busy;
  logic                   done;
  logic                   failed;

  // verilator lint_on UNUSEDSIGNAL

  modport regs(
      output start,
      output target,
      output page,
      output bias_base,
      output config_write,
      input busy,
      input done,
      input failed
  );
  modport bias(
      input start,
      input target,
      input page,
      input bias_base,
      input config_write,
      output busy,
      output done,
      output failed
  );
endinterface
