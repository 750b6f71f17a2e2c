// register block to maintenance sequencer: the sequencer holds MAINT_CMD to MAINT_SETWAY, the
// register block decodes APB and shows the sequencer's status
interface sea_regs_maint_if;
  import sea_pkg::*;

  localparam int unsigned OFFSET_W = 3;

  // a group whose unit is not connected yet is left unread at the top
  // verilator lint_off UNUSEDSIGNAL
  logic                     write;
  logic    [  OFFSET_W-1:0] offset;
  logic    [APB_DATA_W-1:0] data;
  logic    [APB_DATA_W-1:0] read_data;
  window_t                  host_window;
  window_t                  dev_window;

  logic                     busy;
  logic                     done;
  logic                     refused;
  // verilator lint_on UNUSEDSIGNAL

  modport regs(
      output write,
      output offset,
      output data,
      output host_window,
      output dev_window,
      input read_data,
      input busy,
      input done,
      input refused
  );
  modport maint(
      input write,
      input offset,
      input data,
      input host_window,
      input dev_window,
      output read_data,
      output busy,
      output done,
      output refused
  );
endinterface
