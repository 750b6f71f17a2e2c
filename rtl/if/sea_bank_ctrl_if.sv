// registers and a bank: injection, error reports, event pulses, sweep progress
interface sea_bank_ctrl_if;
  import sea_pkg::*;

  inj_cfg_t                     inj;
  logic                         inj_done;

  logic                         err_valid;
  err_report_t                  err;

  bank_events_t                 events;

  logic                         sweep_done;
  logic         [SET_IDX_W-1:0] sweep_set;

  modport regs(
      output inj,
      input inj_done,
      input err_valid,
      input err,
      input events,
      input sweep_done,
      input sweep_set
  );
  modport bank(
      input inj,
      output inj_done,
      output err_valid,
      output err,
      output events,
      output sweep_done,
      output sweep_set
  );
  modport mon(
      input inj,
      input inj_done,
      input err_valid,
      input err,
      input events,
      input sweep_done,
      input sweep_set
  );
endinterface
