// register block and sequencer under test, with stand-ins for every unit around them
class sea_regs_env;
  virtual sea_regs_tb_if tb;
  sea_apb_driver apb;
  sea_maint_bank bank[$];
  int unsigned capacity;
  int unsigned ways;
  int unsigned banks;
  bit device_mem;
  int unsigned ports;
  int unsigned mshrs;
  int unsigned engines;
  int unsigned walkers;

  function new(virtual sea_regs_tb_if tb, virtual sea_apb_tb_if apb_vif, int unsigned capacity,
               int unsigned ways, int unsigned banks, bit device_mem, int unsigned ports,
               int unsigned mshrs, int unsigned engines, int unsigned walkers);
    this.tb         = tb;
    this.apb        = new(apb_vif);
    this.capacity   = capacity;
    this.ways       = ways;
    this.banks      = banks;
    this.device_mem = device_mem;
    this.ports      = ports;
    this.mshrs      = mshrs;
    this.engines    = engines;
    this.walkers    = walkers;
  endfunction

  function void add_bank(virtual sea_bank_op_if vif);
    sea_maint_bank stand_in = new(vif, tb, bank.size());
    bank.push_back(stand_in);
  endfunction

  function void quiet_inputs();
    tb.sweep_done     <= 1'b0;
    tb.link_up        <= 1'b0;
    tb.err_valid      <= '0;
    tb.err            <= '0;
    tb.events         <= '0;
    tb.inj_write      <= '0;
    tb.flip_busy      <= 1'b0;
    tb.flip_done      <= 1'b0;
    tb.pf_latency     <= '0;
    tb.pf_issued      <= '0;
    tb.pf_used        <= '0;
    tb.pf_late        <= '0;
    tb.pf_unused      <= '0;
    tb.pf_demand_miss <= '0;
    tb.pf_dropped     <= '0;
    tb.pf_hidden      <= '0;
  endfunction

  task reset();
    @(posedge tb.clk);
    tb.rst_n <= 1'b0;
    quiet_inputs();
    repeat (4) @(posedge tb.clk);
    tb.rst_n <= 1'b1;
    @(posedge tb.clk);
  endtask

  // releases reset with an APB access whose setup phase is the first cycle out of reset
  task reset_with_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                         output logic [31:0] rdata, output bit slverr, output bit ready);
    @(posedge tb.clk);
    tb.rst_n <= 1'b0;
    quiet_inputs();
    repeat (4) @(posedge tb.clk);
    tb.rst_n        <= 1'b1;
    apb.vif.psel    <= 1'b1;
    apb.vif.penable <= 1'b0;
    apb.vif.pwrite  <= write;
    apb.vif.paddr   <= addr;
    apb.vif.pwdata  <= write ? wdata : '0;
    apb.vif.pstrb   <= write ? 4'hf : 4'h0;
    @(posedge tb.clk);
    apb.vif.penable <= 1'b1;
    @(negedge tb.clk);
    ready  = apb.vif.pready;
    rdata  = apb.vif.prdata;
    slverr = apb.vif.pslverr;
    @(posedge tb.clk);
    apb.drive_idle();
  endtask

  // each test starts from reset; a test passes when it checked something and found no error
  task run(string tests);
    sea_maint_tests maint = new(this);
    sea_regs_tests regs = new(this);
    string names[$];
    apb.drive_idle();
    foreach (bank[b]) bank[b].start();
    names = {
      "regs_reset_values",
      "regs_read_write",
      "regs_pslverr",
      "regs_w1c_irq",
      "regs_counters",
      "regs_counter_wrap",
      "regs_pf_outputs",
      "regs_flip",
      "regs_inject_rewrite",
      "maint_range_all_banks",
      "maint_range_rate",
      "maint_range_stalled_bank",
      "maint_setway",
      "maint_error_rules",
      "maint_command_while_busy",
      "maint_back_to_back",
      "maint_interrupt",
      "maint_reset_midcommand"
    };
    foreach (names[i]) begin
      int unsigned errors_before;
      longint unsigned checks_before;
      string name = names[i];
      if (tests != "all" && name.substr(0, tests.len() - 1) != tests) continue;
      errors_before = sea_tb_report::errors;
      checks_before = sea_tb_report::checks;
      reset();
      case (name)
        "regs_reset_values":        regs.reset_values();
        "regs_read_write":          regs.read_write();
        "regs_pslverr":             regs.pslverr();
        "regs_w1c_irq":             regs.w1c_irq();
        "regs_counters":            regs.counters();
        "regs_counter_wrap":        regs.counter_wrap();
        "regs_pf_outputs":          regs.pf_outputs();
        "regs_flip":                regs.flip();
        "regs_inject_rewrite":      regs.inject_rewrite();
        "maint_range_all_banks":    maint.range_all_banks();
        "maint_range_rate":         maint.range_rate();
        "maint_range_stalled_bank": maint.range_stalled_bank();
        "maint_setway":             maint.setway();
        "maint_error_rules":        maint.error_rules();
        "maint_command_while_busy": maint.command_while_busy();
        "maint_back_to_back":       maint.back_to_back();
        "maint_interrupt":          maint.interrupt();
        "maint_reset_midcommand":   maint.reset_midcommand();
        default:                    sea_tb_report::error("tb", {"unknown test ", name});
      endcase
      if (sea_tb_report::errors == errors_before && sea_tb_report::checks > checks_before) begin
        $display("TEST %s PASS checks %0d", name, sea_tb_report::checks - checks_before);
      end else begin
        $display("TEST %s FAIL checks %0d", name, sea_tb_report::checks - checks_before);
      end
    end
  endtask
endclass
