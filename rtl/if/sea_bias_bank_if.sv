// bank and bias unit (d build): bias lookups for device memory misses, answered by MSHR
// index, and the pages the flip contexts hold
interface sea_bias_bank_if;
  import sea_pkg::*;
  import sea_devmem_pkg::*;

  logic                                    lookup_valid;
  logic                                    lookup_ready;
  logic    [  LINE_ADDR_W-1:0]             lookup_line;
  logic    [   MSHR_IDX_W-1:0]             lookup_mshr;

  // sunk every cycle by the bank
  logic                                    answer_valid;
  logic    [   MSHR_IDX_W-1:0]             answer_mshr;
  logic                                    answer_device;

  // device window, for the bank's choice of a line's memory
  window_t                                 dev_window;

  // misses to a marked page wait in their MSHRs; pass_home lets a context's flush pass misses
  // that wait for the home
  logic    [FLIP_CONTEXTS-1:0]             mark_valid;
  logic    [FLIP_CONTEXTS-1:0][PAGE_W-1:0] mark_page;
  logic    [FLIP_CONTEXTS-1:0]             pass_home;

  modport bank(
      output lookup_valid,
      input lookup_ready,
      output lookup_line,
      output lookup_mshr,
      input answer_valid,
      input answer_mshr,
      input answer_device,
      input dev_window,
      input mark_valid,
      input mark_page,
      input pass_home
  );
  modport bias(
      input lookup_valid,
      output lookup_ready,
      input lookup_line,
      input lookup_mshr,
      output answer_valid,
      output answer_mshr,
      output answer_device,
      output dev_window,
      output mark_valid,
      output mark_page,
      output pass_home
  );
  modport mon(
      input lookup_valid,
      input lookup_ready,
      input lookup_line,
      input lookup_mshr,
      input answer_valid,
      input answer_mshr,
      input answer_device,
      input dev_window,
      input mark_valid,
      input mark_page,
      input pass_home
  );
endinterface
