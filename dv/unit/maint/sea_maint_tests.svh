// maintenance tests through the registers, bank stand-ins behind the sequencer
class sea_maint_tests;
  sea_regs_env env;
  sea_maint_model model;

  function new(sea_regs_env env);
    this.env = env;
    model = new(env.capacity, env.ways, env.banks, env.device_mem);
  endfunction

  // a host window of 2^19 to 2^20 pages and the device window right above it; the H build
  // ignores the device window writes
  task open_windows();
    longint unsigned host_pages;
    longint unsigned dev_pages;
    model.host_base  = {$urandom_range(1 << 30, 1), 4'($urandom())};
    host_pages       = $urandom_range(1 << 20, 1 << 19);
    model.host_limit = model.host_base + host_pages;
    dev_pages        = $urandom_range(1 << 20, 1 << 19);
    model.dev_base   = model.host_limit;
    model.dev_limit  = model.dev_base + dev_pages;
    env.apb.set_host_window(PAGE_W'(model.host_base), PAGE_W'(model.host_limit));
    env.apb.write_ok(REG_DEV_BASE_LO, model.dev_base[31:0]);
    env.apb.write_ok(REG_DEV_BASE_HI, 32'(model.dev_base[PAGE_W-1:32]));
    env.apb.write_ok(REG_DEV_LIMIT_LO, model.dev_limit[31:0]);
    env.apb.write_ok(REG_DEV_LIMIT_HI, 32'(model.dev_limit[PAGE_W-1:32]));
  endtask

  // a range in the host window, or in the D build in either window
  function sea_maint_cmd random_range(int unsigned max_lines);
    sea_maint_cmd cmd = new();
    longint unsigned base;
    longint unsigned limit;
    longint unsigned span;
    bit device;
    device        = model.device_mem && $urandom_range(1) == 1;
    base          = device ? model.dev_base : model.host_base;
    limit         = device ? model.dev_limit : model.host_limit;
    span          = (limit - base) * 64 - max_lines;
    cmd.op        = maint_op_e'($urandom_range(3, 1));
    cmd.by_setway = 1'b0;
    cmd.lines     = $urandom_range(max_lines, 1);
    cmd.line      = LINE_ADDR_W'(base * 64 + ({$urandom(), $urandom()} % span));
    return cmd;
  endfunction

  function sea_maint_cmd random_setway();
    sea_maint_cmd cmd = new();
    cmd.op        = maint_op_e'($urandom_range(3, 1));
    cmd.by_setway = 1'b1;
    cmd.set       = $urandom_range(model.sets - 1);
    cmd.way       = $urandom_range(model.ways - 1);
    cmd.bank      = $urandom_range(model.banks - 1);
    return cmd;
  endfunction

  // registers first, then the command word with GO
  task write_command(sea_maint_cmd cmd);
    logic [ADDR_W-1:0] address;
    address = {cmd.line, 6'b0};
    if (cmd.by_setway) begin
      env.apb.write_ok(REG_MAINT_SETWAY,
                       (32'(cmd.bank) << 24) | (32'(cmd.way) << 16) | 32'(cmd.set));
    end else begin
      env.apb.write_ok(REG_MAINT_ADDR_LO, address[31:0]);
      env.apb.write_ok(REG_MAINT_ADDR_HI, 32'(address[47:32]));
      env.apb.write_ok(REG_MAINT_LINES, cmd.lines);
    end
    env.apb.write_ok(REG_MAINT_CMD, 32'h8000_0000 | (32'(cmd.by_setway) << 4) | 32'(cmd.op));
  endtask

  task read_status(output logic [31:0] status);
    env.apb.read_ok(REG_MAINT_STATUS, status);
  endtask

  task wait_done(int unsigned timeout, string what, output bit reached);
    logic [31:0] status;
    longint unsigned start = sea_tb_report::cycle;
    reached = 1'b0;
    while (sea_tb_report::cycle - start < timeout) begin
      read_status(status);
      // DONE may still stand from an earlier command, so completion is BUSY low with DONE set
      if (status[1:0] == 2'b10) begin
        reached = 1'b1;
        return;
      end
    end
    sea_tb_report::error("maint", $sformatf("%s: no DONE within %0d cycles", what, timeout));
  endtask

  task clear_status();
    env.apb.write_ok(REG_MAINT_STATUS, 32'h6);
    env.apb.write_ok(REG_IRQ_STATUS, 32'h7);
  endtask

  function bit same_op(line_op_t got, line_op_t want);
    if (got.kind != want.kind || got.by_setway != want.by_setway ||
        got.source != OP_SRC_MAINT) begin
      return 1'b0;
    end
    return want.by_setway ? (got.set == want.set && got.way == want.way) : (got.line == want.line);
  endfunction

  // every bank received exactly the operations the model gives, in any order
  function void check_ops(sea_maint_cmd cmd, string what);
    line_op_t want[MAX_BANKS][$];
    model.expected(cmd, want);
    for (int b = 0; b < env.banks; b++) begin
      line_op_t got[$];
      got = env.bank[b].received;
      if (!sea_tb_report::check(
              got.size() == want[b].size(),
              "maint",
              $sformatf(
                  "%s: bank %0d got %0d operations, expected %0d (%s)",
                  what,
                  b,
                  got.size(),
                  want[b].size(),
                  cmd.image())
          )) begin
        continue;
      end
      foreach (want[b][i]) begin
        int found = -1;
        foreach (got[j]) begin
          if (same_op(got[j], want[b][i])) begin
            found = j;
            break;
          end
        end
        if (!sea_tb_report::check(
                found >= 0,
                "maint",
                $sformatf(
                    "%s: bank %0d missing operation on line 0x%0h (%s)",
                    what,
                    b,
                    want[b][i].line,
                    cmd.image())
            )) begin
          break;
        end
        got.delete(found);
      end
    end
  endfunction

  function void clear_banks();
    for (int b = 0; b < env.banks; b++) env.bank[b].clear();
  endfunction

  task bank_setup(int unsigned ready_percent, int unsigned max_delay);
    for (int b = 0; b < env.banks; b++) begin
      env.bank[b].ready_percent = ready_percent;
      env.bank[b].max_delay     = max_delay;
      env.bank[b].stalled       = 1'b0;
    end
    open_windows();
  endtask

  // one command from write to completion, then its operations, status and interrupt
  task run_command(sea_maint_cmd cmd, string what, int unsigned timeout = 20000);
    bit reached;
    logic [31:0] value;
    clear_banks();
    write_command(cmd);
    wait_done(timeout, what, reached);
    if (!reached) return;
    check_ops(cmd, what);
    read_status(value);
    void'(sea_tb_report::check(
        value[2:0] == 3'b010,
        "maint",
        $sformatf(
            "%s: MAINT_STATUS 0x%0h, expected DONE only", what, value)
    ));
    env.apb.read_ok(REG_IRQ_STATUS, value);
    void'(sea_tb_report::check(value[0], "maint", $sformatf("%s: IRQ_STATUS.MAINT not set", what)));
    clear_status();
  endtask

  task range_all_banks();
    bank_setup(60, 16);
    for (int k = 0; k < 12; k++) begin
      sea_maint_cmd cmd = random_range(k < 6 ? 3 * env.banks : 200);
      // ranges on the window edges
      if (k == 0) begin
        cmd.line  = LINE_ADDR_W'(model.host_limit * 64 - 20);
        cmd.lines = 20;
      end else if (k == 1) begin
        cmd.line  = LINE_ADDR_W'(model.host_base * 64);
        cmd.lines = 7;
      end else if (k == 2 && model.device_mem) begin
        cmd.line  = LINE_ADDR_W'(model.dev_limit * 64 - 9);
        cmd.lines = 9;
      end
      run_command(cmd, $sformatf("range %0d", k));
    end
  endtask

  // with every bank ready the range goes out at one line a cycle
  task range_rate();
    sea_maint_cmd cmd;
    longint unsigned first;
    longint unsigned last;
    longint unsigned per_cycle[longint unsigned];
    bank_setup(100, 4);
    cmd = random_range(1);
    cmd.lines = 64;
    run_command(cmd, "range rate");
    first = 64'hffff_ffff_ffff_ffff;
    last  = 0;
    for (int b = 0; b < env.banks; b++) begin
      foreach (env.bank[b].taken_cycle[i]) begin
        longint unsigned c = env.bank[b].taken_cycle[i];
        if (c < first) first = c;
        if (c > last) last = c;
        if (per_cycle.exists(c)) per_cycle[c]++;
        else per_cycle[c] = 1;
      end
    end
    void'(sea_tb_report::check(
        last - first <= 64 + 2,
        "maint",
        $sformatf(
            "range rate: 64 lines took %0d cycles from first to last", last - first + 1)
    ));
    foreach (per_cycle[c]) begin
      void'(sea_tb_report::check(
          per_cycle[c] == 1,
          "maint",
          $sformatf(
              "range rate: %0d lines taken in cycle %0d", per_cycle[c], c)
      ));
    end
  endtask

  // bank 0 holds ready low; every other bank still gets all its lines
  task range_stalled_bank();
    sea_maint_cmd cmd;
    bit reached;
    logic [31:0] status;
    int unsigned others;
    bank_setup(70, 8);
    env.bank[0].stalled = 1'b1;
    cmd = random_range(1);
    cmd.lines = 16 * env.banks;
    clear_banks();
    write_command(cmd);
    repeat (400) @(posedge env.tb.clk);
    others = 0;
    for (int b = 1; b < env.banks; b++) others += env.bank[b].received.size();
    void'(sea_tb_report::check(
        others == 16 * (env.banks - 1),
        "maint",
        $sformatf(
            "stalled bank: other banks got %0d of %0d lines", others, 16 * (env.banks - 1))
    ));
    void'(sea_tb_report::check(
        env.bank[0].received.size() == 0,
        "maint",
        "stalled bank: bank 0 took a line while not ready"
    ));
    read_status(status);
    void'(sea_tb_report::check(
        status[1:0] == 2'b01,
        "maint",
        $sformatf(
            "stalled bank: MAINT_STATUS 0x%0h while bank 0 stalls", status)
    ));
    env.bank[0].stalled = 1'b0;
    wait_done(20000, "stalled bank", reached);
    if (reached) check_ops(cmd, "stalled bank");
    clear_status();
  endtask

  task setway();
    sea_maint_cmd cmd;
    bank_setup(50, 20);
    for (int k = 0; k < 12; k++) begin
      cmd = random_setway();
      if (k == 0) begin
        cmd.set  = model.sets - 1;
        cmd.way  = model.ways - 1;
        cmd.bank = model.banks - 1;
      end
      run_command(cmd, $sformatf("set/way %0d", k));
    end
  endtask

  // each refused command sets ERROR, sends nothing and leaves DONE clear
  task refused_case(sea_maint_cmd cmd, string what);
    logic [31:0] status;
    void'(sea_tb_report::check(
        model.refused(cmd, 1'b0), "maint", $sformatf("%s: the model accepts it", what)
    ));
    clear_banks();
    write_command(cmd);
    read_status(status);
    void'(sea_tb_report::check(
        status[2:0] == 3'b100,
        "maint",
        $sformatf(
            "%s: MAINT_STATUS 0x%0h, expected ERROR only", what, status)
    ));
    repeat (20) @(posedge env.tb.clk);
    for (int b = 0; b < env.banks; b++) begin
      void'(sea_tb_report::check(
          env.bank[b].received.size() == 0,
          "maint",
          $sformatf(
              "%s: bank %0d got an operation", what, b)
      ));
    end
    env.apb.read_ok(REG_IRQ_STATUS, status);
    void'(sea_tb_report::check(!status[0], "maint", $sformatf("%s: IRQ_STATUS.MAINT set", what)));
    env.apb.write_ok(REG_MAINT_STATUS, 32'h2);
    read_status(status);
    void'(sea_tb_report::check(
        status[2], "maint", $sformatf("%s: writing DONE cleared ERROR", what)
    ));
    env.apb.write_ok(REG_MAINT_STATUS, 32'h4);
    read_status(status);
    void'(sea_tb_report::check(
        status[2:0] == 3'b000,
        "maint",
        $sformatf(
            "%s: MAINT_STATUS 0x%0h after clearing ERROR", what, status)
    ));
  endtask

  task error_rules();
    sea_maint_cmd cmd;
    bank_setup(100, 4);
    cmd = random_range(8);
    cmd.op = MAINT_NONE;
    refused_case(cmd, "range with operation 0");
    cmd = random_setway();
    cmd.op = MAINT_NONE;
    refused_case(cmd, "set/way with operation 0");
    cmd = random_range(8);
    cmd.lines = 0;
    refused_case(cmd, "range of 0 lines");
    cmd = random_range(8);
    cmd.lines = (1 << 24) + 1;
    refused_case(cmd, "range of 2^24 + 1 lines");
    cmd = random_range(8);
    cmd.lines = (1 << 25) - 1;
    refused_case(cmd, "range of 2^25 - 1 lines");
    if (model.sets < (1 << SET_IDX_W)) begin
      cmd = random_setway();
      cmd.set = model.sets;
      refused_case(cmd, "set beyond the build");
    end
    if (model.ways < MAX_WAYS) begin
      cmd = random_setway();
      cmd.way = model.ways;
      refused_case(cmd, "way beyond the build");
    end
    if (model.banks < MAX_BANKS) begin
      cmd = random_setway();
      cmd.bank = model.banks;
      refused_case(cmd, "bank beyond the build");
    end
    window_rules();

    // the largest legal range is accepted; reset ends it
    begin
      logic [31:0] status;
      cmd = random_range(8);
      cmd.line = LINE_ADDR_W'(model.host_base * 64);
      cmd.lines = 1 << 24;
      write_command(cmd);
      read_status(status);
      void'(sea_tb_report::check(
          status[2:0] == 3'b001,
          "maint",
          $sformatf(
              "range of 2^24 lines: MAINT_STATUS 0x%0h, expected BUSY", status)
      ));
      env.reset();
    end
  endtask

  // ranges not all in the host window or all in the device window are refused
  task window_rules();
    sea_maint_cmd cmd;
    logic [31:0] status;
    cmd = random_range(8);
    cmd.line = LINE_ADDR_W'(model.host_base * 64 - 1);
    cmd.lines = 2;
    refused_case(cmd, "range from the line below the host window");
    cmd = random_range(8);
    cmd.line = LINE_ADDR_W'(model.host_base * 64 - 64);
    cmd.lines = 64;
    refused_case(cmd, "range of the page below the host window");
    cmd = random_range(8);
    cmd.line = LINE_ADDR_W'(model.host_limit * 64 - 3);
    cmd.lines = model.device_mem ? 4 : 3 + $urandom_range(64, 1);
    refused_case(cmd, "range across the host window limit");
    cmd = random_range(8);
    cmd.line = '1 - LINE_ADDR_W'(5);
    cmd.lines = 20;
    refused_case(cmd, "range past the highest line address");
    cmd = random_range(8);
    cmd.lines = (1 << 24) - 1;
    cmd.line = LINE_ADDR_W'(model.host_limit * 64 - 100);
    refused_case(cmd, "range of 2^24 - 1 lines from near the host window limit");
    if (model.device_mem) begin
      cmd = random_range(8);
      cmd.line = LINE_ADDR_W'(model.dev_limit * 64 - 1);
      cmd.lines = 2;
      refused_case(cmd, "range across the device window limit");
    end else begin
      // the device window registers ignore writes, so the window stays empty
      cmd = random_range(8);
      cmd.line = LINE_ADDR_W'(model.dev_base * 64 + 70);
      cmd.lines = 3;
      refused_case(cmd, "range above the host window in the H build");
    end

    // a window write between the range and the GO write counts
    cmd = random_range(8);
    cmd.line = LINE_ADDR_W'(model.host_limit * 64 - 64);
    cmd.lines = 1;
    clear_banks();
    env.apb.write_ok(REG_MAINT_ADDR_LO, {cmd.line[25:0], 6'b0});
    env.apb.write_ok(REG_MAINT_ADDR_HI, 32'(cmd.line[LINE_ADDR_W-1:26]));
    env.apb.write_ok(REG_MAINT_LINES, cmd.lines);
    model.host_limit = model.host_limit - 1;
    env.apb.write_ok(REG_HOST_LIMIT_LO, model.host_limit[31:0]);
    env.apb.write_ok(REG_HOST_LIMIT_HI, 32'(model.host_limit[PAGE_W-1:32]));
    env.apb.write_ok(REG_MAINT_CMD, 32'h8000_0000 | 32'(cmd.op));
    read_status(status);
    void'(sea_tb_report::check(
        model.refused(cmd, 1'b0) && status[2:0] == 3'b100,
        "maint",
        $sformatf(
            "window shrunk just before GO: MAINT_STATUS 0x%0h, expected ERROR only", status)
    ));
    repeat (20) @(posedge env.tb.clk);
    for (int b = 0; b < env.banks; b++) begin
      void'(sea_tb_report::check(
          env.bank[b].received.size() == 0,
          "maint",
          $sformatf(
              "window shrunk just before GO: bank %0d got an operation", b)
      ));
    end
    env.apb.write_ok(REG_MAINT_STATUS, 32'h4);

    // and the same range is accepted once the window is grown back just before GO
    model.host_limit = model.host_limit + 1;
    env.apb.write_ok(REG_HOST_LIMIT_LO, model.host_limit[31:0]);
    env.apb.write_ok(REG_HOST_LIMIT_HI, 32'(model.host_limit[PAGE_W-1:32]));
    env.apb.write_ok(REG_MAINT_CMD, 32'h8000_0000 | 32'(cmd.op));
    begin
      bit reached;
      wait_done(2000, "window grown just before GO", reached);
      if (reached) check_ops(cmd, "window grown just before GO");
    end
    clear_status();
  endtask

  // a command written while one runs is refused and the first completes alone
  task command_while_busy();
    sea_maint_cmd first;
    sea_maint_cmd second;
    bit reached;
    logic [31:0] status;
    bank_setup(30, 30);
    first = random_range(1);
    first.lines = 40;
    clear_banks();
    write_command(first);
    second = random_setway();
    write_command(second);
    read_status(status);
    void'(sea_tb_report::check(
        status[2:0] == 3'b101,
        "maint",
        $sformatf(
            "busy: MAINT_STATUS 0x%0h, expected BUSY and ERROR", status)
    ));
    second = random_range(4);
    write_command(second);
    wait_done(20000, "busy", reached);
    if (reached) check_ops(first, "busy");
    read_status(status);
    void'(sea_tb_report::check(
        status[2:0] == 3'b110,
        "maint",
        $sformatf(
            "busy: MAINT_STATUS 0x%0h, expected DONE and ERROR", status)
    ));
    clear_status();
  endtask

  // commands one after another, with DONE left set between some of them
  task back_to_back();
    bank_setup(80, 10);
    for (int k = 0; k < 10; k++) begin
      sea_maint_cmd cmd = ($urandom_range(1) == 0) ? random_setway() : random_range(40);
      bit reached;
      clear_banks();
      write_command(cmd);
      wait_done(20000, $sformatf("back-to-back %0d", k), reached);
      if (!reached) return;
      check_ops(cmd, $sformatf("back-to-back %0d", k));
      if (k % 3 == 0) clear_status();
    end
    clear_status();
  endtask

  // registered interrupt pin and write-one-to-clear of both status registers
  task interrupt();
    logic [31:0] value;
    sea_maint_cmd cmd;
    bank_setup(100, 3);
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
    run_command_keep(random_range(5), "irq disabled");
    void'(sea_tb_report::check(
        env.apb.vif.irq === 1'b0, "maint", "irq high with IRQ_ENABLE.MAINT clear"
    ));
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h1);
    repeat (2) @(posedge env.tb.clk);
    void'(sea_tb_report::check(
        env.apb.vif.irq === 1'b1, "maint", "irq low with IRQ_STATUS.MAINT and IRQ_ENABLE.MAINT set"
    ));
    env.apb.write_ok(REG_IRQ_STATUS, 32'h6);
    env.apb.read_ok(REG_IRQ_STATUS, value);
    void'(sea_tb_report::check(value[0], "maint", "IRQ_STATUS.MAINT cleared by writing 0"));
    env.apb.write_ok(REG_MAINT_STATUS, 32'h0);
    read_status(value);
    void'(sea_tb_report::check(value[1], "maint", "MAINT_STATUS.DONE cleared by writing 0"));
    env.apb.write_ok(REG_MAINT_STATUS, 32'h2);
    read_status(value);
    void'(sea_tb_report::check(!value[1], "maint", "MAINT_STATUS.DONE not cleared by W1C"));
    env.apb.write_ok(REG_IRQ_STATUS, 32'h1);
    env.apb.read_ok(REG_IRQ_STATUS, value);
    void'(sea_tb_report::check(!value[0], "maint", "IRQ_STATUS.MAINT not cleared by W1C"));
    repeat (2) @(posedge env.tb.clk);
    void'(sea_tb_report::check(
        env.apb.vif.irq === 1'b0, "maint", "irq high after IRQ_STATUS.MAINT was cleared"
    ));
    cmd = random_setway();
    run_command_keep(cmd, "irq enabled");
    repeat (2) @(posedge env.tb.clk);
    void'(sea_tb_report::check(
        env.apb.vif.irq === 1'b1, "maint", "irq low after a command completed with the enable set"
    ));
    clear_status();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
  endtask

  task run_command_keep(sea_maint_cmd cmd, string what);
    bit reached;
    clear_banks();
    write_command(cmd);
    wait_done(20000, what, reached);
    if (reached) check_ops(cmd, what);
  endtask

  // reset in mid-command abandons it; the next command runs normally
  task reset_midcommand();
    sea_maint_cmd cmd;
    logic [31:0] status;
    bank_setup(40, 20);
    cmd = random_range(1);
    cmd.lines = 500;
    clear_banks();
    write_command(cmd);
    repeat (60) @(posedge env.tb.clk);
    env.reset();
    read_status(status);
    void'(sea_tb_report::check(
        status == 0, "maint", $sformatf("after reset MAINT_STATUS 0x%0h", status)
    ));
    clear_banks();
    repeat (40) @(posedge env.tb.clk);
    for (int b = 0; b < env.banks; b++) begin
      void'(sea_tb_report::check(
          env.bank[b].received.size() == 0,
          "maint",
          $sformatf(
              "bank %0d got an operation after reset", b)
      ));
    end
    open_windows();
    run_command(random_range(30), "after reset");

    // a GO in the first cycle out of reset starts a set/way command on the reset registers
    begin
      logic [31:0] rdata;
      bit slverr;
      bit ready;
      sea_maint_cmd first = new();
      first.op        = MAINT_CLEAN;
      first.by_setway = 1'b1;
      clear_banks();
      env.reset_with_access(1'b1, REG_MAINT_CMD, 32'h8000_0011, rdata, slverr, ready);
      void'(sea_tb_report::check(
          ready && !slverr,
          "maint",
          $sformatf(
              "GO in the first cycle after reset: pready %0d pslverr %0d", ready, slverr)
      ));
      begin
        bit reached;
        wait_done(2000, "first cycle", reached);
        if (reached) check_ops(first, "first cycle");
      end
      env.reset_with_access(1'b0, REG_MAINT_STATUS, '0, rdata, slverr, ready);
      void'(sea_tb_report::check(
          ready && !slverr && rdata == '0,
          "maint",
          $sformatf(
              "read in the first cycle after reset: 0x%0h", rdata)
      ));
    end
  endtask
endclass
