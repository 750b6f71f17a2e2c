// register block and prefetch units: controls out, measured latency and metric events in
interface sea_regs_pf_if #(
    parameter int unsigned BANKS = 1
);
  localparam int unsigned RESERVE_W = 8;
  localparam int unsigned TIMEOUT_W = 8;
  localparam int unsigned DISTANCE_W = 6;
  localparam int unsigned AFFINITY_W = 8;
  localparam int unsigned LATENCY_W = 16;
  localparam int unsigned DROP_SOURCES = BANKS + 2;
  localparam int unsigned DROP_W = 4;

  // a group whose unit is not connected yet is left unread at the top
  // verilator lint_off UNUSEDSIGNAL
  logic                                   stride_enable;
  logic                                   walk_enable;
  logic [   RESERVE_W-1:0]                reserve;
  logic [   TIMEOUT_W-1:0]                walk_timeout;
  logic [  DISTANCE_W-1:0]                distance_max;
  logic [  AFFINITY_W-1:0]                affinity;
  logic [   LATENCY_W-1:0]                latency;

  // one pulse per bank and event a cycle, hidden adds its cycles; drops are counts a cycle from
  // each bank, the stride unit (element BANKS) and the walkers (element BANKS + 1)
  logic [       BANKS-1:0]                issued;
  logic [       BANKS-1:0]                used;
  logic [       BANKS-1:0]                late;
  logic [       BANKS-1:0]                unused;
  logic [       BANKS-1:0]                demand_miss;
  logic [DROP_SOURCES-1:0][   DROP_W-1:0] dropped;
  logic [       BANKS-1:0][LATENCY_W-1:0] hidden;

  // verilator lint_on UNUSEDSIGNAL

  modport regs(
      output stride_enable,
      output walk_enable,
      output reserve,
      output walk_timeout,
      output distance_max,
      output affinity,
      input latency,
      input issued,
      input used,
      input late,
      input unused,
      input demand_miss,
      input dropped,
      input hidden
  );
  modport pf(
      input stride_enable,
      input walk_enable,
      input reserve,
      input walk_timeout,
      input distance_max,
      input affinity,
      output latency,
      output issued,
      output used,
      output late,
      output unused,
      output demand_miss,
      output dropped,
      output hidden
  );
endinterface
