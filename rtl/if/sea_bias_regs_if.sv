// registers and the d build units: device window, bias table base, flip commands and
// their status, bias cache counters
interface sea_bias_regs_if;
  import sea_pkg::*;

  window_t              dev_window;
  logic    [ADDR_W-1:0] bias_base;
  // a write to BIAS_BASE_* or DEV_* empties the bias cache
  logic                 config_write;

  logic                 flip_go;
  logic    [PAGE_W-1:0] flip_page;
  logic                 flip_target;
  logic                 flip_refused;
  logic                 flip_busy;
  logic                 flip_done;
  // with flip_done: the table update failed
  logic                 flip_failed;
  // either context runs a flip
  logic                 flip_active;

  logic                 bias_hit;
  logic                 bias_miss;

  modport regs(
      output dev_window,
      output bias_base,
      output config_write,
      output flip_go,
      output flip_page,
      output flip_target,
      input flip_refused,
      input flip_busy,
      input flip_done,
      input flip_failed,
      input flip_active,
      input bias_hit,
      input bias_miss
  );
  modport bias(
      input dev_window,
      input bias_base,
      input config_write,
      input flip_go,
      input flip_page,
      input flip_target,
      output flip_refused,
      output flip_busy,
      output flip_done,
      output flip_failed,
      output flip_active,
      output bias_hit,
      output bias_miss
  );
  modport devmem(input dev_window);
endinterface
