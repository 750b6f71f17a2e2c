// maintenance commands through the registers, with their status, interrupt and model outcome
class sea_maint_driver;
  sea_tb_env env;
  sea_maint_outcome outcome;

  // a drop the testbench cannot place exactly is optional in the model
  bit exact_drops = 1'b1;
  bit check_irq_pin = 1'b1;
  int unsigned done_commands[4];
  int unsigned setway_commands;
  int unsigned failed_commands;
  longint go_cycle;
  longint done_cycle;
  bit running;

  function new(sea_tb_env env);
    this.env = env;
    outcome  = new(env.model, env.host);
  endfunction

  task start();
    fork
      outcome.track();
      widen_writeback_window();
    join_none
  endtask

  // a clean's data can leave long after the clean took its place, and the line keeps taking
  // stores meanwhile, so a writeback may carry any value since the command started
  task widen_writeback_window();
    forever begin
      @(posedge env.ctrl.clk);
      if (running) begin
        env.model.writeback_window = longint'(sea_tb_report::cycle) - go_cycle + 64;
      end else begin
        env.model.writeback_window = 64;
      end
    end
  endtask

  static function int unsigned set_of(logic [LINE_ADDR_W-1:0] line);
    return int'((line / sea_tb_cfg::banks) % sea_tb_cfg::sets());
  endfunction

  // lines the model knows inside a range, or in one set of one bank
  function void known_in_range(logic [LINE_ADDR_W-1:0] first, longint unsigned count,
                               ref logic [LINE_ADDR_W-1:0] lines[$]);
    lines.delete();
    foreach (env.model.line_known[line]) begin
      if (line - first < count) begin
        lines.push_back(line);
      end
    end
  endfunction

  function void known_in_set(int unsigned set, int unsigned bank,
                             ref logic [LINE_ADDR_W-1:0] lines[$]);
    lines.delete();
    foreach (env.model.line_known[line]) begin
      if (env.bank_of(line) == bank && set_of(line) == set) begin
        lines.push_back(line);
      end
    end
  endfunction

  task program_range(logic [LINE_ADDR_W-1:0] first, longint unsigned count);
    env.apb.write_ok(REG_MAINT_ADDR_LO, {first[25:0], 6'd0});
    env.apb.write_ok(REG_MAINT_ADDR_HI, 32'(first[LINE_ADDR_W-1:26]));
    env.apb.write_ok(REG_MAINT_LINES, 32'(count));
  endtask

  task program_setway(int unsigned set, int unsigned way, int unsigned bank);
    env.apb.write_ok(REG_MAINT_SETWAY, {5'd0, 3'(bank), 4'd0, 4'(way), 16'(set)});
  endtask

  // the status read right after GO
  task go(maint_op_e op, bit setway, output logic [31:0] status);
    go_cycle = longint'(sea_tb_report::cycle);
    running  = 1'b1;
    env.apb.write_ok(REG_MAINT_CMD, {1'b1, 26'd0, setway, 2'd0, 2'(op)});
    env.apb.read_ok(REG_MAINT_STATUS, status);
  endtask

  task check_irq_line(string what);
    logic [31:0] irq_status;
    logic [31:0] irq_enable;
    env.apb.read_ok(REG_IRQ_STATUS, irq_status);
    env.apb.read_ok(REG_IRQ_ENABLE, irq_enable);
    env.wait_cycles(2);
    void'(sea_tb_report::check(
        env.apb.vif.irq === ((irq_status[2:0] & irq_enable[2:0]) != 0),
        "maint",
        $sformatf(
            "%s: irq %b with IRQ_STATUS 0x%0h IRQ_ENABLE 0x%0h",
            what,
            env.apb.vif.irq,
            irq_status,
            irq_enable)
    ));
  endtask

  // DONE, no ERROR, the interrupt cause, then both cleared by W1C
  task wait_done(string what, longint unsigned timeout_cycles, output bit done);
    logic [31:0] status;
    logic [31:0] flags;
    logic [31:0] irq_status;
    longint start;
    start = longint'(sea_tb_report::cycle);
    done  = 1'b0;
    while (longint'(sea_tb_report::cycle) - start < longint'(timeout_cycles)) begin
      env.apb.read_ok(REG_MAINT_STATUS, status);
      if (status[1]) begin
        done = 1'b1;
        break;
      end
      env.wait_cycles(4);
    end
    done_cycle = longint'(sea_tb_report::cycle);
    running = 1'b0;
    if (!done) begin
      failed_commands++;
      sea_tb_report::error("maint", $sformatf(
                           "%s: MAINT_STATUS 0x%0h, no DONE within %0d cycles of GO at %0d",
                           what,
                           status,
                           timeout_cycles,
                           go_cycle
                           ));
      return;
    end
    env.apb.read_ok(REG_STATUS, flags);
    env.apb.read_ok(REG_IRQ_STATUS, irq_status);
    void'(sea_tb_report::check(
        !status[0] && !status[2] && !flags[2] && irq_status[0],
        "maint",
        $sformatf(
            "%s: MAINT_STATUS 0x%0h STATUS 0x%0h IRQ_STATUS 0x%0h at DONE",
            what,
            status,
            flags,
            irq_status)
    ));
    if (check_irq_pin) begin
      check_irq_line({what, " at DONE"});
    end
    env.apb.write_ok(REG_MAINT_STATUS, 32'h2);
    env.apb.write_ok(REG_IRQ_STATUS, 32'h1);
    env.apb.read_ok(REG_MAINT_STATUS, status);
    env.apb.read_ok(REG_IRQ_STATUS, irq_status);
    void'(sea_tb_report::check(
        status[1] == 1'b0 && irq_status[0] == 1'b0,
        "maint",
        $sformatf(
            "%s: MAINT_STATUS 0x%0h IRQ_STATUS 0x%0h after W1C", what, status, irq_status)
    ));
    if (check_irq_pin) begin
      check_irq_line({what, " after W1C"});
    end
  endtask

  task start_checked(maint_op_e op, bit setway, string what);
    logic [31:0] status;
    go(op, setway, status);
    void'(sea_tb_report::check(
        status[0] && !status[2],
        "maint",
        $sformatf(
            "%s: MAINT_STATUS 0x%0h right after GO, expected BUSY", what, status)
    ));
  endtask

  task run_range(maint_op_e op, logic [LINE_ADDR_W-1:0] first, longint unsigned count, string what,
                 output bit done);
    run_range_within(op, first, count,
                     3000 + 4 * count / sea_tb_cfg::banks + 40 * count / sea_tb_cfg::banks, what,
                     done);
  endtask

  // DONE must come within limit cycles of GO
  task run_range_within(maint_op_e op, logic [LINE_ADDR_W-1:0] first, longint unsigned count,
                        longint unsigned limit, string what, output bit done);
    logic [LINE_ADDR_W-1:0] lines[$];
    sea_maint_drop drops[$];
    program_range(first, count);
    if (op == MAINT_INV) begin
      known_in_range(first, count, lines);
      outcome.begin_invalidate(lines, !exact_drops, longint'(sea_tb_report::cycle), drops);
    end
    start_checked(op, 1'b0, what);
    wait_done(what, limit, done);
    if (op == MAINT_INV) begin
      outcome.end_invalidate(drops, longint'(sea_tb_report::cycle));
    end
    if (done) begin
      done_commands[op]++;
    end
  endtask

  task run_setway(maint_op_e op, int unsigned set, int unsigned way, int unsigned bank, string what,
                  output bit done);
    logic [LINE_ADDR_W-1:0] lines[$];
    sea_maint_drop drops[$];
    program_setway(set, way, bank);
    if (op == MAINT_INV) begin
      known_in_set(set, bank, lines);
      outcome.begin_invalidate(lines, 1'b1, longint'(sea_tb_report::cycle), drops);
    end
    start_checked(op, 1'b1, what);
    wait_done(what, 3000, done);
    if (op == MAINT_INV) begin
      outcome.end_invalidate(drops, longint'(sea_tb_report::cycle));
    end
    if (done) begin
      done_commands[op]++;
      setway_commands++;
    end
  endtask

  // a refused command sets ERROR and does nothing; BUSY only if another command runs
  task expect_refused(maint_op_e op, bit setway, bit other_running, string what);
    logic [31:0] status;
    go(op, setway, status);
    void'(sea_tb_report::check(
        status[2] && status[0] == other_running,
        "maint",
        $sformatf(
            "%s: MAINT_STATUS 0x%0h after a refused GO, expected ERROR%s",
            what,
            status,
            other_running ? " and BUSY" : " without BUSY")
    ));
    if (!other_running) begin
      running = 1'b0;
      env.wait_cycles(16);
      env.apb.read_ok(REG_MAINT_STATUS, status);
      void'(sea_tb_report::check(
          status[1:0] == 2'b00,
          "maint",
          $sformatf(
              "%s: MAINT_STATUS 0x%0h, a refused command ran", what, status)
      ));
    end
    env.apb.write_ok(REG_MAINT_STATUS, 32'h4);
    env.apb.read_ok(REG_MAINT_STATUS, status);
    void'(sea_tb_report::check(
        status[2] == 1'b0, "maint", $sformatf("%s: ERROR still set after W1C (0x%0h)", what, status)
    ));
  endtask
endclass

// shared steps of the maintenance tests
virtual class sea_test_maint_base extends sea_test_base;
  sea_maint_driver maint;

  function new(sea_tb_env env);
    super.new(env);
    budget = 600000;
    maint  = new(env);
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
  endfunction

  function logic [LINE_ADDR_W-1:0] window_line(longint unsigned index);
    return env.pool_base[AXI_ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(index);
  endfunction

  function int unsigned count_ops(logic [LINE_ADDR_W-1:0] line, longint since, d2h_req_op_e op);
    int unsigned count;
    count = 0;
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since &&
          env.watch.requests[i].op == op) begin
        count++;
      end
    end
    return count;
  endfunction

  function int unsigned writebacks(logic [LINE_ADDR_W-1:0] line, longint since);
    return count_ops(line, since, DREQ_WB_CLEAN) + count_ops(line, since, DREQ_DIRTY_EVICT);
  endfunction

  // requests that bring a line in: its misses and upgrades
  function int unsigned fetches(logic [LINE_ADDR_W-1:0] line, longint since);
    return count_ops(line, since, DREQ_RD_SHARED) + count_ops(line, since, DREQ_RD_OWN) +
        count_ops(line, since, DREQ_UPGRADE);
  endfunction

  // a request answered Retry is sent again with its tag, so only the answered one counts
  function int unsigned granted_fetches(logic [LINE_ADDR_W-1:0] line, longint since);
    int unsigned count;
    count = 0;
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since &&
          env.watch.requests[i].op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE} &&
          env.watch.requests[i].answer != HRSP_RETRY) begin
        count++;
      end
    end
    return count;
  endfunction

  // home memory against the model, with nothing in flight and no modified copy anywhere
  function void check_memory(logic [LINE_ADDR_W-1:0] line, string what);
    logic [LINE_W-1:0] data;
    sea_mem_op probe;
    int unsigned differing;
    int first;
    env.model.init_line(line);
    data = env.host.home.read_memory(line);
    probe = new(PORT_PEER, line, longint'(sea_tb_report::cycle));
    probe.complete_cycle = probe.issue_cycle;
    probe.pending = 1'b0;
    differing = 0;
    first = -1;
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      if (env.model.check_byte({line, 6'(i)}, data[i*8+:8], probe) != 1) begin
        differing++;
        if (first < 0) begin
          first = i;
        end
      end
    end
    void'(sea_tb_report::check(
        differing == 0,
        "test",
        $sformatf(
            "%s: home memory of line 0x%0h differs from the model in %0d bytes, from byte %0d",
            what,
            line,
            differing,
            first)
    ));
    void'(sea_tb_report::check(
        !env.host.home.read_poison(line), "test", $sformatf("%s: home memory poisoned", what)
    ));
  endfunction

  task store_data(int unsigned port, logic [LINE_ADDR_W-1:0] line, output logic [LINE_W-1:0] data);
    sea_axi_item item;
    env.model.init_line(line);
    data = random_line();
    store_line(port, line, data, item);
    void'(sea_tb_report::check(
        item.bresp == 2'(RESP_OKAY), "test", $sformatf("store to line 0x%0h failed", line)
    ));
  endtask

  // a load of the line sends a request, counted also in CNT_MISS
  task expect_miss(int unsigned port, logic [LINE_ADDR_W-1:0] line, string what,
                   bit check_counter = 1'b1);
    sea_axi_item item;
    longint since;
    logic [31:0] misses_before;
    logic [31:0] misses_after;
    env.apb.read_ok(REG_CNT_MISS, misses_before);
    since = longint'(sea_tb_report::cycle);
    load_line(port, line, item);
    env.wait_cycles(4);
    env.apb.read_ok(REG_CNT_MISS, misses_after);
    void'(sea_tb_report::check(
        granted_fetches(
            line, since
        ) == 1,
        "test",
        $sformatf(
            "%s: line 0x%0h sent %0d granted requests on reload, expected a miss",
            what,
            line,
            granted_fetches(
                line, since
            ))
    ));
    if (check_counter) begin
      void'(sea_tb_report::check(
          misses_after - misses_before == 1,
          "test",
          $sformatf(
              "%s: CNT_MISS rose by %0d on reload of line 0x%0h, expected 1",
              what,
              misses_after - misses_before,
              line)
      ));
    end
  endtask

  task expect_hit(int unsigned port, logic [LINE_ADDR_W-1:0] line, string what);
    sea_axi_item item;
    longint since;
    since = longint'(sea_tb_report::cycle);
    load_line(port, line, item);
    void'(sea_tb_report::check(
        fetches(
            line, since
        ) == 0,
        "test",
        $sformatf(
            "%s: line 0x%0h sent %0d requests, expected a hit", what, line, fetches(line, since))
    ));
  endtask

  // a load that must return exactly this line, an expectation kept apart from the model
  task expect_value(int unsigned port, logic [LINE_ADDR_W-1:0] line, logic [LINE_W-1:0] value,
                    string what);
    sea_axi_item item;
    load_line(port, line, item);
    void'(sea_tb_report::check(
        item.rdata.size() == 2 && {item.rdata[1], item.rdata[0]} == value,
        "test",
        $sformatf(
            "%s: line 0x%0h read back other data than expected", what, line)
    ));
  endtask
endclass

// range clean, invalidate and clean-invalidate: status, interrupt, memory image, misses
class sea_test_dir_maint_range extends sea_test_maint_base;
  localparam int unsigned WINDOW_PAGES = 16;

  function new(sea_tb_env env);
    super.new(env);
  endfunction

  // a small host window, so a command can cover all of it
  virtual function void configure();
    super.configure();
    env.window_base = env.pool_base[AXI_ADDR_W-1:PAGE_OFF_W];
    env.window_limit = env.window_base + PAGE_W'(WINDOW_PAGES);
    env.model.window_base = env.window_base;
    env.model.window_limit = env.window_limit;
  endfunction

  task check_fields();
    logic [31:0] value;
    logic [31:0] status;
    env.apb.read_ok(REG_MAINT_STATUS, status);
    void'(sea_tb_report::check(
        status == 0, "test", $sformatf("MAINT_STATUS 0x%0h after reset", status)
    ));
    env.apb.write_ok(REG_MAINT_ADDR_LO, 32'hffff_ffff);
    env.apb.read_ok(REG_MAINT_ADDR_LO, value);
    void'(sea_tb_report::check(
        value == 32'hffff_ffc0, "test", $sformatf("MAINT_ADDR_LO reads 0x%0h", value)
    ));
    env.apb.write_ok(REG_MAINT_ADDR_HI, 32'hffff_ffff);
    env.apb.read_ok(REG_MAINT_ADDR_HI, value);
    void'(sea_tb_report::check(
        value == 32'h0000_ffff, "test", $sformatf("MAINT_ADDR_HI reads 0x%0h", value)
    ));
    env.apb.write_ok(REG_MAINT_LINES, 32'hffff_ffff);
    env.apb.read_ok(REG_MAINT_LINES, value);
    void'(sea_tb_report::check(
        value == 32'h01ff_ffff, "test", $sformatf("MAINT_LINES reads 0x%0h", value)
    ));
    env.apb.write_ok(REG_MAINT_SETWAY, 32'hffff_ffff);
    env.apb.read_ok(REG_MAINT_SETWAY, value);
    void'(sea_tb_report::check(
        value == 32'h070f_ffff, "test", $sformatf("MAINT_SETWAY reads 0x%0h", value)
    ));

    // fields without GO read back and start nothing
    env.apb.write_ok(REG_MAINT_CMD, 32'h0000_0013);
    env.apb.read_ok(REG_MAINT_CMD, value);
    void'(sea_tb_report::check(
        value == 32'h0000_0013, "test", $sformatf("MAINT_CMD reads 0x%0h", value)
    ));
    env.wait_cycles(8);
    env.apb.read_ok(REG_MAINT_STATUS, status);
    void'(sea_tb_report::check(
        status == 0, "test", $sformatf("MAINT_STATUS 0x%0h after a write without GO", status)
    ));
  endtask

  virtual task body();
    logic [LINE_W-1:0] data;
    logic [LINE_W-1:0] previous;
    logic [LINE_W-1:0] kept[logic [LINE_ADDR_W-1:0]];
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_ADDR_W-1:0] first;
    logic [LINE_ADDR_W-1:0] spread[$];
    logic [31:0] value;
    longint since;
    int unsigned count;
    bit done;
    sea_axi_item item;

    maint.start();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h1);
    check_fields();

    // clean of one modified line: WbClean, memory current, the line stays and is clean
    line = window_line(3);
    store_data(0, line, data);
    since = longint'(sea_tb_report::cycle);
    maint.run_range(MAINT_CLEAN, line, 1, "clean of one line", done);
    void'(sea_tb_report::check(
        count_ops(
            line, since, DREQ_WB_CLEAN
        ) == 1 && writebacks(
            line, since
        ) == 1,
        "test",
        $sformatf(
            "clean of one line: %0d WbClean, %0d writebacks",
            count_ops(
                line, since, DREQ_WB_CLEAN
            ),
            writebacks(
                line, since
            ))
    ));
    void'(sea_tb_report::check(
        env.host.home.read_memory(
            line
        ) == data,
        "test",
        "clean of one line: home memory does not hold the stored line"
    ));
    check_memory(line, "clean of one line");
    expect_hit(port_of(1), line, "load after clean");
    since = longint'(sea_tb_report::cycle);
    maint.run_range(MAINT_CLEAN, line, 1, "second clean of one line", done);
    void'(sea_tb_report::check(
        writebacks(
            line, since
        ) == 0,
        "test",
        $sformatf(
            "second clean of a clean line sent %0d writebacks", writebacks(line, since))
    ));
    since = longint'(sea_tb_report::cycle);
    store_data(port_of(2), line, data);
    void'(sea_tb_report::check(
        fetches(
            line, since
        ) == 0,
        "test",
        $sformatf(
            "store after clean sent %0d requests, the line must be held E", fetches(line, since))
    ));

    // clean-invalidate of one modified line: written back, then missing
    line = window_line(5);
    store_data(0, line, data);
    since = longint'(sea_tb_report::cycle);
    maint.run_range(MAINT_CLEAN_INV, line, 1, "clean-invalidate of one line", done);
    void'(sea_tb_report::check(
        count_ops(
            line, since, DREQ_DIRTY_EVICT
        ) == 1 && writebacks(
            line, since
        ) == 1,
        "test",
        $sformatf(
            "clean-invalidate of one line: %0d writebacks, expected one DirtyEvict",
            writebacks(
                line, since
            ))
    ));
    void'(sea_tb_report::check(
        env.host.home.read_memory(
            line
        ) == data,
        "test",
        "clean-invalidate of one line: home memory does not hold the stored line"
    ));
    check_memory(line, "clean-invalidate of one line");
    expect_miss(port_of(1), line, "load after clean-invalidate");

    // invalidate of a modified line: no writeback, the store is lost, memory reads again
    line = window_line(7);
    env.model.init_line(line);
    previous = env.host.home.read_memory(line);
    store_data(0, line, data);
    since = longint'(sea_tb_report::cycle);
    maint.run_range(MAINT_INV, line, 1, "invalidate of one modified line", done);
    void'(sea_tb_report::check(
        writebacks(
            line, since
        ) == 0,
        "test",
        $sformatf(
            "invalidate of one line: %0d writebacks", writebacks(line, since))
    ));
    expect_miss(port_of(1), line, "load after invalidate");
    expect_value(port_of(2), line, previous, "load after invalidate");

    // invalidate of a clean line keeps its value
    line = window_line(9);
    env.model.init_line(line);
    previous = env.host.home.read_memory(line);
    load_line(0, line, item);
    maint.run_range(MAINT_INV, line, 1, "invalidate of one clean line", done);
    expect_miss(port_of(1), line, "load after invalidate of a clean line");
    expect_value(port_of(1), line, previous, "load after invalidate of a clean line");

    // a range across the banks, from an odd line: modified, clean and absent lines
    first = window_line(41);
    count = 3 * sea_tb_cfg::banks + 2;
    for (int unsigned i = 0; i < count; i++) begin
      line = first + LINE_ADDR_W'(i);
      env.model.init_line(line);
      if (i % 3 == 0) begin
        store_data(port_of(i), line, data);
        kept[line] = data;
      end else if (i % 3 == 1) begin
        load_line(port_of(i), line, item);
      end
    end
    since = longint'(sea_tb_report::cycle);
    maint.run_range(MAINT_CLEAN, first, count, "clean across the banks", done);
    for (int unsigned i = 0; i < count; i++) begin
      line = first + LINE_ADDR_W'(i);
      void'(sea_tb_report::check(
          count_ops(
              line, since, DREQ_WB_CLEAN
          ) == (i % 3 == 0 ? 1 : 0) && writebacks(
              line, since
          ) == (i % 3 == 0 ? 1 : 0),
          "test",
          $sformatf(
              "clean across the banks: line %0d sent %0d writebacks", i, writebacks(line, since))
      ));
      check_memory(line, "clean across the banks");
    end
    since = longint'(sea_tb_report::cycle);
    maint.run_range(MAINT_CLEAN_INV, first, count, "clean-invalidate across the banks", done);
    for (int unsigned i = 0; i < count; i++) begin
      line = first + LINE_ADDR_W'(i);
      void'(sea_tb_report::check(
          writebacks(
              line, since
          ) == 0,
          "test",
          $sformatf(
              "clean-invalidate of cleaned lines: line %0d sent %0d writebacks",
              i,
              writebacks(
                  line, since
              ))
      ));
      if (i % 3 != 2) begin
        expect_miss(port_of(i), line, "load after clean-invalidate across the banks");
      end
    end

    // invalidate across the banks drops every store made since the clean
    for (int unsigned i = 0; i < count; i += 3) begin
      line = first + LINE_ADDR_W'(i);
      store_data(port_of(i), line, data);
    end
    since = longint'(sea_tb_report::cycle);
    maint.run_range(MAINT_INV, first, count, "invalidate across the banks", done);
    for (int unsigned i = 0; i < count; i += 3) begin
      line = first + LINE_ADDR_W'(i);
      void'(sea_tb_report::check(
          writebacks(
              line, since
          ) == 0,
          "test",
          $sformatf(
              "invalidate across the banks: line %0d sent %0d writebacks",
              i,
              writebacks(
                  line, since
              ))
      ));
      expect_value(port_of(i + 1), line, kept[line], "load after invalidate across the banks");
    end

    // the registers are taken at GO: rewriting them while the command runs changes nothing
    line = window_line(100);
    store_data(0, line, data);
    first = window_line(200);
    store_data(port_of(1), first, data);
    since = longint'(sea_tb_report::cycle);
    maint.program_range(line, 4);
    maint.start_checked(MAINT_CLEAN, 1'b0, "clean with registers rewritten");
    maint.program_range(first, 1);
    env.apb.write_ok(REG_MAINT_SETWAY, 32'h0);
    maint.wait_done("clean with registers rewritten", 4000, done);
    void'(sea_tb_report::check(
        writebacks(
            line, since
        ) == 1 && writebacks(
            first, since
        ) == 0,
        "test",
        $sformatf(
            "clean with registers rewritten: %0d writebacks in range, %0d outside",
            writebacks(
                line, since
            ),
            writebacks(
                first, since
            ))
    ));
    env.apb.read_ok(REG_MAINT_CMD, value);
    void'(sea_tb_report::check(
        value == 32'h0000_0001, "test", $sformatf("MAINT_CMD reads 0x%0h after GO", value)
    ));

    // refused commands
    maint.program_range(window_line(0), 4);
    maint.expect_refused(MAINT_NONE, 1'b0, 1'b0, "operation 0");
    maint.program_range(window_line(0), 0);
    maint.expect_refused(MAINT_CLEAN, 1'b0, 1'b0, "range of 0 lines");
    maint.program_range(window_line(0), (1 << 24) + 1);
    maint.expect_refused(MAINT_CLEAN_INV, 1'b0, 1'b0, "range above 2^24 lines");

    // a second command while one runs is refused, and the first still completes
    line = window_line(300);
    store_data(0, line, data);
    maint.program_range(window_line(0), WINDOW_PAGES * LINES_PER_PAGE);
    maint.start_checked(MAINT_CLEAN, 1'b0, "clean of the window");
    maint.expect_refused(MAINT_INV, 1'b0, 1'b1, "command while one runs");
    maint.wait_done("clean of the window", 8000, done);
    check_memory(line, "clean of the window");
    expect_hit(port_of(1), line, "load after the first command");

    // a range outside the windows is refused and sends nothing
    since = longint'(sea_tb_report::cycle);
    maint.program_range(LINE_ADDR_W'(env.window_limit) * LINES_PER_PAGE, 2 * LINES_PER_PAGE);
    maint.expect_refused(MAINT_CLEAN_INV, 1'b0, 1'b0, "clean-invalidate outside the windows");
    env.wait_cycles(40);
    count = 0;
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].cycle >= since) begin
        count++;
      end
    end
    void'(sea_tb_report::check(
        count == 0,
        "test",
        $sformatf(
            "clean-invalidate outside the windows sent %0d link requests", count)
    ));

    // clean-invalidate of the whole window
    for (int unsigned k = 0; k < 12; k++) begin
      spread.push_back(window_line(17 + k * 85));
      store_data(port_of(k), spread[k], data);
    end
    since = longint'(sea_tb_report::cycle);
    maint.run_range(MAINT_CLEAN_INV, window_line(0), WINDOW_PAGES * LINES_PER_PAGE,
                    "clean-invalidate of the window", done);
    foreach (spread[k]) begin
      void'(sea_tb_report::check(
          count_ops(
              spread[k], since, DREQ_DIRTY_EVICT
          ) == 1 && writebacks(
              spread[k], since
          ) == 1,
          "test",
          $sformatf(
              "clean-invalidate of the window: line 0x%0h sent %0d writebacks",
              spread[k],
              writebacks(
                  spread[k], since
              ))
      ));
      check_memory(spread[k], "clean-invalidate of the window");
      expect_miss(port_of(k), spread[k], "load after clean-invalidate of the window");
    end
    void'(sea_tb_report::check(
        maint.done_commands[MAINT_CLEAN] >= 3 && maint.done_commands[MAINT_INV] >= 3 &&
            maint.done_commands[MAINT_CLEAN_INV] >= 3,
        "test",
        $sformatf(
            "commands done: %0d clean, %0d invalidate, %0d clean-invalidate",
            maint.done_commands[MAINT_CLEAN],
            maint.done_commands[MAINT_INV],
            maint.done_commands[MAINT_CLEAN_INV])
    ));
    env.final_readback(touched);
  endtask
endclass

// set/way operations on valid and invalid ways, and on a line under atomics
class sea_test_dir_maint_setway extends sea_test_maint_base;
  int unsigned atomics_per_port = 24;

  function new(sea_tb_env env);
    super.new(env);
  endfunction

  task all_ways(maint_op_e op, int unsigned set, int unsigned bank, string what);
    bit done;
    for (int unsigned way = 0; way < sea_tb_cfg::ways; way++) begin
      maint.run_setway(op, set, way, bank, $sformatf("%s way %0d", what, way), done);
    end
  endtask

  virtual task body();
    logic [LINE_ADDR_W-1:0] lines[$];
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_W-1:0] data;
    logic [LINE_W-1:0] previous;
    logic [63:0] counters[4];
    longint since;
    int unsigned bank;
    int unsigned set;
    int unsigned total;
    int unsigned finished;
    bit done;
    sea_axi_item item;

    maint.start();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h1);
    bank = sea_tb_cfg::banks - 1;

    // targets beyond the build are refused
    maint.program_setway(sea_tb_cfg::sets(), 0, 0);
    maint.expect_refused(MAINT_CLEAN, 1'b1, 1'b0, "set beyond the build");
    if (sea_tb_cfg::ways < MAX_WAYS) begin
      maint.program_setway(0, sea_tb_cfg::ways, 0);
      maint.expect_refused(MAINT_CLEAN_INV, 1'b1, 1'b0, "way beyond the build");
    end
    if (sea_tb_cfg::banks < MAX_BANKS) begin
      maint.program_setway(0, 0, sea_tb_cfg::banks);
      maint.expect_refused(MAINT_INV, 1'b1, 1'b0, "bank beyond the build");
    end

    // invalid ways: nothing to do, nothing on the link
    since = longint'(sea_tb_report::cycle);
    all_ways(MAINT_CLEAN_INV, 41, bank, "empty set");
    void'(sea_tb_report::check(
        env.watch.requests.size() == 0 || env.watch.requests[$].cycle < since,
        "test",
        "set/way operations on an empty set sent link requests"
    ));

    // a full set of modified lines: each way's clean writes back exactly the line it holds
    set = 37;
    for (int unsigned i = 0; i < sea_tb_cfg::ways; i++) begin
      lines.push_back(env.conflict_line(i, bank, set));
      store_data(port_of(i), lines[i], data);
    end
    since = longint'(sea_tb_report::cycle);
    for (int unsigned way = 0; way < sea_tb_cfg::ways; way++) begin
      maint.run_setway(MAINT_CLEAN, set, way, bank, $sformatf("clean way %0d", way), done);
      total = 0;
      foreach (lines[i]) begin
        total += writebacks(lines[i], since);
      end
      void'(sea_tb_report::check(
          total == way + 1,
          "test",
          $sformatf(
              "after set/way clean of ways 0 to %0d, %0d writebacks", way, total)
      ));
    end
    foreach (lines[i]) begin
      void'(sea_tb_report::check(
          count_ops(
              lines[i], since, DREQ_WB_CLEAN
          ) == 1 && writebacks(
              lines[i], since
          ) == 1,
          "test",
          $sformatf(
              "set/way clean of every way: line 0x%0h sent %0d writebacks",
              lines[i],
              writebacks(
                  lines[i], since
              ))
      ));
      check_memory(lines[i], "set/way clean");
    end

    // the cleaned lines stay E: stores need no request; clean-invalidate writes back and drops
    since = longint'(sea_tb_report::cycle);
    foreach (lines[i]) begin
      store_data(port_of(i + 1), lines[i], data);
    end
    foreach (lines[i]) begin
      void'(sea_tb_report::check(
          fetches(
              lines[i], since
          ) == 0,
          "test",
          $sformatf(
              "store after set/way clean: line 0x%0h sent %0d requests",
              lines[i],
              fetches(
                  lines[i], since
              ))
      ));
    end
    since = longint'(sea_tb_report::cycle);
    all_ways(MAINT_CLEAN_INV, set, bank, "clean-invalidate");
    foreach (lines[i]) begin
      void'(sea_tb_report::check(
          count_ops(
              lines[i], since, DREQ_DIRTY_EVICT
          ) == 1 && writebacks(
              lines[i], since
          ) == 1,
          "test",
          $sformatf(
              "set/way clean-invalidate: line 0x%0h sent %0d writebacks",
              lines[i],
              writebacks(
                  lines[i], since
              ))
      ));
      check_memory(lines[i], "set/way clean-invalidate");
      expect_miss(port_of(i), lines[i], "load after set/way clean-invalidate");
    end

    // invalidate by set/way loses the store
    set  = 43;
    line = env.conflict_line(0, bank, set);
    env.model.init_line(line);
    previous = env.host.home.read_memory(line);
    store_data(0, line, data);
    since = longint'(sea_tb_report::cycle);
    all_ways(MAINT_INV, set, bank, "invalidate");
    void'(sea_tb_report::check(
        writebacks(
            line, since
        ) == 0,
        "test",
        $sformatf(
            "set/way invalidate sent %0d writebacks", writebacks(line, since))
    ));
    expect_miss(port_of(1), line, "load after set/way invalidate");
    expect_value(port_of(1), line, previous, "load after set/way invalidate");

    // fetch-adds from every port while every way of the line's set is clean-invalidated
    set  = 47;
    line = env.conflict_line(0, bank, set);
    env.model.init_line(line);
    touch(line);
    previous = env.host.home.read_memory(line);
    for (int unsigned c = 0; c < 4; c++) begin
      counters[c] = previous[c*64+:64];
    end
    finished = 0;
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        begin
          sea_axi_item adds[$];
          for (int unsigned n = 0; n < atomics_per_port; n++) begin
            automatic int unsigned c = $urandom % 4;
            automatic logic [63:0] operand = 64'($urandom_range(1, 1000));
            sea_axi_item add;
            add = env.atomic_item(WOP_FETCH_ADD, {line, 6'(c * 8)}, 1'b1, operand);
            counters[c] += operand;
            env.masters[port].post(add);
            adds.push_back(add);
            env.wait_cycles($urandom_range(0, 40));
          end
          foreach (adds[i]) begin
            adds[i].wait_done();
            void'(sea_tb_report::check(
                adds[i].bresp == 2'(RESP_OKAY),
                "test",
                $sformatf(
                    "fetch-add under set/way operations failed: %s", adds[i].describe())
            ));
          end
          finished++;
        end
      join_none
    end
    while (finished < env.ports) begin
      maint.run_setway($urandom % 4 == 0 ? MAINT_CLEAN : MAINT_CLEAN_INV, set,
                       $urandom % sea_tb_cfg::ways, bank, "set/way under atomics", done);
    end
    all_ways(MAINT_CLEAN_INV, set, bank, "final clean-invalidate");
    data = env.host.home.read_memory(line);
    for (int unsigned c = 0; c < 4; c++) begin
      void'(sea_tb_report::check(
          data[c*64+:64] == counters[c],
          "test",
          $sformatf(
              "counter %0d in home memory 0x%0h, expected 0x%0h (an increment was lost)",
              c,
              data[c*64+:64],
              counters[c])
      ));
    end
    check_memory(line, "line under atomics");
    void'(sea_tb_report::check(
        maint.setway_commands >= 3 * sea_tb_cfg::ways,
        "test",
        $sformatf(
            "only %0d set/way commands done", maint.setway_commands)
    ));
    env.final_readback(touched);
  endtask
endclass

// invalidate of a modified host line leaves the home recording the device in M: the home serves
// the device's next read from memory, and takes RspI to a snoop in between as the drop
class sea_test_dir_maint_inv_dirty extends sea_test_maint_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    // a store miss is granted M, so the home records the modified copy
    env.host.home.own_grant_e_percent = 0;
    env.host.home.retry_percent = 0;
    env.host.home.snoop_race_percent = 0;
  endfunction

  task dirty_then_invalidate(logic [LINE_ADDR_W-1:0] line, string what,
                             output logic [LINE_W-1:0] previous);
    logic [LINE_W-1:0] data;
    longint since;
    bit done;
    touch(line);
    env.model.init_line(line);
    previous = env.host.home.read_memory(line);
    store_data(0, line, data);
    void'(sea_tb_report::check(
        env.host.home.device_state(
            line
        ) == MESI_M,
        "dir_maint_inv_dirty",
        $sformatf(
            "%s: the home records %s for the stored line",
            what,
            state_name(env.host.home.device_state(line)))
    ));
    since = longint'(sea_tb_report::cycle);
    maint.run_range(MAINT_INV, line, 1, what, done);
    void'(sea_tb_report::check(
        done && writebacks(
            line, since
        ) == 0 && env.host.home.device_state(
            line
        ) == MESI_M,
        "dir_maint_inv_dirty",
        $sformatf(
            "%s: %0d writebacks, home records %s",
            what,
            writebacks(
                line, since
            ),
            state_name(env.host.home.device_state(line)))
    ));
  endtask

  task peer_finish(string what);
    repeat (4000) begin
      if (env.host.peer.outstanding() == 0) begin
        return;
      end
      env.wait_cycles(1);
    end
    sea_tb_report::error("dir_maint_inv_dirty", $sformatf("%s: the peer did not finish", what));
  endtask

  virtual task body();
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_W-1:0] previous;
    int unsigned requests_before;
    int unsigned snoops_before;
    string what;
    maint.start();

    // the device's next read is served from memory
    line = window_line(5);
    dirty_then_invalidate(line, "invalidate before a read", previous);
    requests_before = env.host.home.dropped_dirty_requests;
    expect_miss(port_of(1), line, "read after the invalidate");
    expect_value(port_of(0), line, previous, "read after the invalidate");
    void'(sea_tb_report::check(
        env.host.home.dropped_dirty_requests == requests_before + 1,
        "dir_maint_inv_dirty",
        $sformatf(
            "read after the invalidate: the home served %0d reads from M",
            env.host.home.dropped_dirty_requests - requests_before)
    ));

    // a snoop in between, SnpInv for a peer store and SnpShared for a peer load
    for (int unsigned k = 0; k < 2; k++) begin
      what = k == 0 ? "SnpInv after the invalidate" : "SnpShared after the invalidate";
      line = window_line(9 + 2 * k);
      dirty_then_invalidate(line, what, previous);
      snoops_before = env.host.home.dropped_dirty_snoops;
      env.host.peer.start(line, k == 0 ? PEER_STORE : PEER_LOAD);
      peer_finish(what);
      void'(sea_tb_report::check(
          env.host.home.dropped_dirty_snoops == snoops_before + 1 &&
              env.host.home.device_state(line) == MESI_I,
          "dir_maint_inv_dirty",
          $sformatf(
              "%s: %0d RspI from M, home records %s",
              what,
              env.host.home.dropped_dirty_snoops - snoops_before,
              state_name(env.host.home.device_state(line)))
      ));
      if (k == 1) begin
        void'(sea_tb_report::check(
            env.host.home.read_memory(
                line
            ) == previous,
            "dir_maint_inv_dirty",
            $sformatf(
                "%s: home memory changed without a writeback", what)
        ));
        expect_value(port_of(1), line, previous, {what, ", device read"});
      end else begin
        expect_miss(port_of(1), line, {what, ", device read"});
      end
    end
    env.final_readback(touched);
  endtask
endclass

// random traffic, snoops and random maintenance commands of both kinds
class sea_test_rnd_maint extends sea_test_maint_base;
  int unsigned operations = 600;
  sea_traffic  traffic;
  longint unsigned longest_range;
  longint unsigned longest_limit;

  function new(sea_tb_env env);
    super.new(env);
    budget = 1500000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    home.fixed_latency = 1'b0;
    home.delay_max = '{150, 40, 150, 40};
    home.retry_percent = 8;
    home.snoop_race_percent = 15;
    home.starve_percent = '{4, 4, 4, 4};
    env.host.peer.issue_percent = 12;
    foreach (env.masters[p]) begin
      env.masters[p].rready_pct = 70;
      env.masters[p].bready_pct = 70;
    end

    // evictions and writebacks in flight make the instant of a drop unknown
    maint.exact_drops = 1'b0;
  endfunction

  virtual function void build_pool();
    traffic = new(env);
    for (int unsigned i = 0; i < 8; i++) begin
      traffic.lines.push_back(env.contiguous_line(i));
      traffic.burst_lines.push_back(env.contiguous_line(i));
    end
    for (int unsigned i = 0; i < sea_tb_cfg::ways + 4; i++) begin
      traffic.lines.push_back(env.conflict_line(i));
    end
    foreach (traffic.lines[i]) begin
      env.model.init_line(traffic.lines[i]);
      touch(traffic.lines[i]);
    end
  endfunction

  // the range bound of the specification (Maintenance, progress under traffic) for this home:
  // T_line for each line of the busiest bank, T_wait for each line of the range that the
  // traffic uses and one for the start, one latency for the last acknowledgement, and the
  // register and polling path
  virtual function longint unsigned range_limit(logic [LINE_ADDR_W-1:0] first,
                                                longint unsigned count);
    sea_home_model home;
    longint unsigned latency;
    longint unsigned waits;
    longint unsigned shared;
    home = env.host.home;
    latency = longint'(home.delay_max[H2D_RSP] + home.delay_max[H2D_DATA] +
                       home.starve_max_cycles);
    waits = sea_tb_cfg::mshrs / sea_tb_cfg::banks + 8;
    shared = 0;
    foreach (traffic.lines[i]) begin
      if (traffic.lines[i] - first < count) begin
        shared++;
      end
    end
    return 24 * ((count + sea_tb_cfg::banks - 1) / sea_tb_cfg::banks) +
        (shared + 1) * waits * (latency + 12) + latency + 64;
  endfunction

  virtual function void share_pool();
    env.host.peer.set_pool(traffic.lines);
  endfunction

  virtual task random_command(int unsigned index);
    maint_op_e op;
    bit done;
    string what;
    // kinds and operations rotate, so a short run still has every pair
    op   = maint_op_e'(1 + (index + index / 5) % 3);
    what = $sformatf("command %0d %s", index, op.name());
    case ((index + $urandom % 2 * 5) % 10)
      0, 1, 5: begin
        logic [LINE_ADDR_W-1:0] first;
        longint unsigned count;
        first = env.contiguous_line($urandom % 8);
        count = $urandom_range(1, 8);
        maint.run_range_within(op, first, count, range_limit(first, count), {
                               what, " on pool lines"}, done);
      end
      2, 6: begin
        logic [LINE_ADDR_W-1:0] first;
        first = env.conflict_line($urandom % (sea_tb_cfg::ways + 4));
        maint.run_range_within(op, first, 1, range_limit(first, 1), {what, " on a conflict line"},
                               done);
      end
      3: begin
        logic [LINE_ADDR_W-1:0] first;
        longint unsigned count;
        first = env.contiguous_line(0);
        count = 3 * sea_tb_cfg::sets() * sea_tb_cfg::banks + 1;
        maint.run_range_within(op, first, count, range_limit(first, count), {
                               what, " over the first conflict lines"}, done);
        if (done && maint.done_cycle - maint.go_cycle > longest_range) begin
          longest_range = maint.done_cycle - maint.go_cycle;
          longest_limit = range_limit(first, count);
        end
      end
      default: begin
        logic [LINE_ADDR_W-1:0] target;
        target = traffic.pick_line();
        maint.run_setway(op, sea_maint_driver::set_of(target), $urandom % sea_tb_cfg::ways,
                         env.bank_of(target), {what, " by set/way"}, done);
      end
    endcase
  endtask

  virtual task body();
    bit traffic_done;
    int unsigned index;
    maint.start();
    build_pool();
    share_pool();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h1);
    traffic_done = 1'b0;
    fork
      begin
        traffic.run(operations * 4 / (env.ports > 4 ? env.ports : 4));
        traffic_done = 1'b1;
      end
    join_none
    index = 0;
    while (!traffic_done || index < 12) begin
      random_command(index++);
      env.wait_cycles($urandom_range(0, 150));
    end
    env.final_readback(touched);
    if (longest_limit != 0) begin
      figure("long range command", real'(longest_range), "cycles");
      figure("long range command bound", real'(longest_limit), "cycles");
    end
    void'(sea_tb_report::check(
        maint.done_commands[MAINT_CLEAN] > 0 && maint.done_commands[MAINT_INV] > 0 &&
            maint.done_commands[MAINT_CLEAN_INV] > 0 && maint.setway_commands > 0 &&
            env.counts.snoops > 0 && env.model.loads_checked > operations / 4,
        "rnd_maint",
        $sformatf(
            "thin run: %0d clean, %0d invalidate, %0d clean-invalidate, %0d set/way, %0d snoops, %0d loads",
            maint.done_commands[MAINT_CLEAN],
            maint.done_commands[MAINT_INV],
            maint.done_commands[MAINT_CLEAN_INV],
            maint.setway_commands,
            env.counts.snoops,
            env.model.loads_checked)
    ));
  endtask
endclass

// range flushes concurrent with atomics and stores to the same range
class sea_test_rnd_flush_atomics extends sea_test_maint_base;
  int unsigned operations = 600;
  int unsigned counter_adds = 40;
  sea_traffic traffic;
  logic [LINE_ADDR_W-1:0] counter_lines[$];
  logic [63:0] counter_expected[logic [LINE_ADDR_W-1:0]][4];

  function new(sea_tb_env env);
    super.new(env);
    budget = 1500000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    home.fixed_latency = 1'b0;
    home.delay_max = '{120, 40, 120, 40};
    home.retry_percent = 5;
    home.starve_percent = '{2, 2, 2, 2};
    env.host.peer.issue_percent = 0;
    foreach (env.masters[p]) begin
      env.masters[p].rready_pct = 75;
      env.masters[p].bready_pct = 75;
    end
  endfunction

  function void build_pool();
    traffic = new(env);
    traffic.load_pct = 20;
    traffic.store_pct = 15;
    traffic.partial_pct = 15;
    traffic.atomic_pct = 45;
    traffic.atomic_word_count = 8;
    for (int unsigned i = 0; i < 16; i++) begin
      traffic.lines.push_back(env.contiguous_line(i));
      if (i < 8) begin
        traffic.burst_lines.push_back(env.contiguous_line(i));
      end
    end
    for (int unsigned i = 0; i < sea_tb_cfg::ways + 2; i++) begin
      traffic.lines.push_back(env.conflict_line(i));
    end
    for (int unsigned i = 16; i < 20; i++) begin
      counter_lines.push_back(env.contiguous_line(i));
    end
    foreach (traffic.lines[i]) begin
      env.model.init_line(traffic.lines[i]);
      touch(traffic.lines[i]);
    end
    foreach (counter_lines[i]) begin
      logic [LINE_W-1:0] initial_value;
      env.model.init_line(counter_lines[i]);
      touch(counter_lines[i]);
      initial_value = env.host.home.read_memory(counter_lines[i]);
      for (int unsigned c = 0; c < 4; c++) begin
        counter_expected[counter_lines[i]][c] = initial_value[c*128+:64];
      end
    end
  endfunction

  // fetch-adds only, so the final sums are known exactly
  task count_port(int unsigned port);
    sea_axi_item adds[$];
    for (int unsigned n = 0; n < counter_adds; n++) begin
      logic [LINE_ADDR_W-1:0] line;
      int unsigned c;
      logic [63:0] operand;
      bit wide;
      sea_axi_item add;
      line = counter_lines[$urandom%counter_lines.size()];
      c = $urandom % 4;

      // a counter takes adds of one width only, so its final value does not depend on order
      wide = c % 2 == 0;
      operand = 64'($urandom_range(1, 5000));
      if (wide) begin
        counter_expected[line][c] += operand;
      end else begin
        counter_expected[line][c][31:0] += operand[31:0];
      end
      add = env.atomic_item(WOP_FETCH_ADD, {line, 6'(c * 16)}, wide, operand);
      env.masters[port].post(add);
      adds.push_back(add);
      env.wait_cycles($urandom_range(0, 30));
    end
    foreach (adds[i]) begin
      adds[i].wait_done();
    end
  endtask

  virtual task body();
    bit traffic_done;
    bit done;
    int unsigned finished;
    logic [LINE_ADDR_W-1:0] first;
    logic [LINE_ADDR_W-1:0] last;
    longint since;
    logic [LINE_W-1:0] data;
    maint.start();
    build_pool();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h1);
    first = env.contiguous_line(0);
    last = env.conflict_line(sea_tb_cfg::ways + 1);
    traffic_done = 1'b0;
    finished = 0;
    fork
      begin
        traffic.run(operations * 4 / (env.ports > 4 ? env.ports : 4));
        traffic_done = 1'b1;
      end
    join_none
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        begin
          count_port(port);
          finished++;
        end
      join_none
    end
    while (!traffic_done || finished < env.ports) begin
      maint_op_e op;
      op = $urandom % 4 == 0 ? MAINT_CLEAN : MAINT_CLEAN_INV;
      if ($urandom % 6 == 0) begin
        maint.run_range(op, first, last - first + 1, "flush over the conflict lines", done);
      end else begin
        maint.run_range(op, first + LINE_ADDR_W'($urandom % 12), $urandom_range(4, 12),
                        "flush of pool lines", done);
      end
      env.wait_cycles($urandom_range(0, 60));
    end

    // final clean-invalidate of everything: memory holds the model's image, nothing is cached
    env.quiesce();
    since = longint'(sea_tb_report::cycle);
    maint.run_range(MAINT_CLEAN_INV, first, last - first + 1, "final clean-invalidate", done);
    foreach (touched[i]) begin
      check_memory(touched[i], "after the final clean-invalidate");
    end
    foreach (counter_lines[i]) begin
      data = env.host.home.read_memory(counter_lines[i]);
      for (int unsigned c = 0; c < 4; c++) begin
        void'(sea_tb_report::check(
            data[c*128+:64] == counter_expected[counter_lines[i]][c],
            "test",
            $sformatf(
                "counter %0d of line 0x%0h is 0x%0h in home memory, expected 0x%0h",
                c,
                counter_lines[i],
                data[c*128+:64],
                counter_expected[counter_lines[i]][c])
        ));
      end
    end
    foreach (touched[i]) begin
      if (i % 4 == 0) begin
        expect_miss(port_of(i), touched[i], "load after the final clean-invalidate", 1'b0);
      end
    end
    env.final_readback(touched);
    void'(sea_tb_report::check(
        maint.done_commands[MAINT_CLEAN_INV] > 1 && env.model.atomics_checked > operations / 4,
        "rnd_flush_atomics",
        $sformatf(
            "thin run: %0d clean, %0d clean-invalidate, %0d atomics",
            maint.done_commands[MAINT_CLEAN],
            maint.done_commands[MAINT_CLEAN_INV],
            env.model.atomics_checked)
    ));
  endtask
endclass
