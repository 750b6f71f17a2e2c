// a bank's training events and metric samples to the stride unit
interface sea_train_if;
  import sea_pkg::*;
  import sea_pf_pkg::*;

  logic                   valid;
  train_t                 train;
  logic                   issued;
  logic                   hidden_valid;
  logic   [  CYCLE_W-1:0] hidden_cycles;
  logic                   latency_valid;
  logic   [LATENCY_W-1:0] latency_cycles;

  modport bank(
      output valid,
      output train,
      output issued,
      output hidden_valid,
      output hidden_cycles,
      output latency_valid,
      output latency_cycles
  );
  modport pf(
      input valid,
      input train,
      input issued,
      input hidden_valid,
      input hidden_cycles,
      input latency_valid,
      input latency_cycles
  );
  modport mon(
      input valid,
      input train,
      input issued,
      input hidden_valid,
      input hidden_cycles,
      input latency_valid,
      input latency_cycles
  );
endinterface
