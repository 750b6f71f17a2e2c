// registers and a bank: injection, error reports, event pulses, sweep progress
interface sea_bank_ctrl_if;
  import sea_pkg::*;

  inj_cfg_t                     inj;
  logic                         inj_done;

  logic                         err_valid;
  err_report_t                  err;
  // a report found the bank's error queue full and was dropped
  logic                         err_lost;

  bank_events_t                 events;

  logic                         sweep_done;
  logic         [SET_IDX_W-1:0] sweep_set;

  modport regs(
      output inj,
      input inj_done,
      input err_valid,
      input err,
      input err_lost,
      input events,
      input sweep_done,
      input sweep_set
  );
  modport bank(
      input inj,
      output inj_done,
      output err_valid,
      output err,
      output err_lost,
      output events,
      output sweep_done,
      output sweep_set
  );
  modport mon(
      input inj,
      input inj_done,
      input err_valid,
      input err,
      input err_lost,
      input events,
      input sweep_done,
      input sweep_set
  );
endinterface
