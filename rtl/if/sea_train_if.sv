// a bank's training events and metric samples, read by the stride unit and the registers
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

  // counter pulses taken before the bank's event queue, and the bank's drops
  logic                   used;
  logic                   late;
  logic                   unused;
  logic                   demand_miss;
  logic   [          2:0] dropped;

  modport bank(
      output valid,
      output train,
      output issued,
      output hidden_valid,
      output hidden_cycles,
      output latency_valid,
      output latency_cycles,
      output used,
      output late,
      output unused,
      output demand_miss,
      output dropped
  );
  modport pf(
      input valid,
      input train,
      input issued,
      input hidden_valid,
      input hidden_cycles,
      input latency_valid,
      input latency_cycles,
      input used,
      input late,
      input unused,
      input demand_miss,
      input dropped
  );
  modport mon(
      input valid,
      input train,
      input issued,
      input hidden_valid,
      input hidden_cycles,
      input latency_valid,
      input latency_cycles,
      input used,
      input late,
      input unused,
      input demand_miss,
      input dropped
  );
endinterface
