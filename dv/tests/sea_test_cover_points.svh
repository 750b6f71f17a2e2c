// Flips of one page from both contexts. In each round a device-bias page has dirty lines, and
// the second agent's access to it (which starts a host-triggered flip) and software's flip of it
// to host bias come a swept number of cycles apart, either first. Each software flip ends DONE
// without ERROR, the page ends in host bias, the host access finishes, and no write is lost.
class sea_test_dir_flip_same_page extends sea_test_dbuild_base;
  localparam int unsigned PAGE = 0;
  localparam int unsigned DIRTY_LINES = 4;
  localparam int ROUNDS = 24;
  localparam int FIRST_OFFSET = -12;

  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
    initial_bias = 8'b0000_0101;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
    env.host.home.snoop_race_percent = 0;
  endfunction

  task peer_wait(string what);
    repeat (20000) begin
      if (env.host.peer.outstanding() == 0) begin
        return;
      end
      env.wait_cycles(1);
    end
    sea_tb_report::error("dir_flip_same_page", $sformatf("%s: the second agent did not finish", what));
  endtask

  // the software flip's GO write and the host access, offset cycles apart (negative: host first)
  task race(int offset, logic [LINE_ADDR_W-1:0] line, peer_op_e kind);
    bit slverr;
    env.apb.write(REG_FLIP_PAGE_LO, 32'(DEV_BASE + PAGE), slverr);
    env.apb.write(REG_FLIP_PAGE_HI, 32'((DEV_BASE + PAGE) >> 32), slverr);
    fork
      begin
        if (offset < 0) begin
          env.wait_cycles(-offset);
        end
        env.apb.write(REG_FLIP_CMD, 32'h8000_0000, slverr);
      end
      begin
        if (offset > 0) begin
          env.wait_cycles(offset);
        end
        env.host.peer.start(line, kind);
      end
    join
    touch(line);
  endtask

  // software's flip of a device-bias page to device bias, which has nothing to do, raced with
  // the host access that flips the page to host bias; the page may end in either bias
  task same_bias_rounds();
    bit slverr;
    for (int round = 0; round < ROUNDS / 2; round++) begin
      logic [LINE_ADDR_W-1:0] line;
      longint started;
      int offset;
      if (!table_bit(PAGE)) begin
        flip(PAGE, 1'b1, started);
        wait_flip();
      end
      line = device_line(PAGE, 32 + round % 16);
      offset = round - ROUNDS / 4;
      env.apb.write(REG_FLIP_PAGE_LO, 32'(DEV_BASE + PAGE), slverr);
      env.apb.write(REG_FLIP_PAGE_HI, 32'((DEV_BASE + PAGE) >> 32), slverr);
      fork
        begin
          if (offset < 0) begin
            env.wait_cycles(-offset);
          end
          env.apb.write(REG_FLIP_CMD, 32'h8000_0001, slverr);
        end
        begin
          if (offset > 0) begin
            env.wait_cycles(offset);
          end
          env.host.peer.start(line, PEER_LOAD);
        end
      join
      touch(line);
      wait_flip();
      peer_wait($sformatf("same-bias round %0d", round));
    end
  endtask

  virtual task body();
    sea_axi_item item;
    longint started;
    open_device_window();
    for (int round = 0; round < ROUNDS; round++) begin
      // back to device bias, then dirty lines for the flush to write
      if (!table_bit(PAGE)) begin
        flip(PAGE, 1'b1, started);
        wait_flip();
      end
      for (int unsigned i = 0; i < DIRTY_LINES; i++) begin
        store_line(port_of(i), device_line(PAGE, 16 * (round % 4) + i), random_line(), item);
      end
      race(FIRST_OFFSET + round, device_line(PAGE, 16 * (round % 4) + DIRTY_LINES + round % 8),
           round % 2 ? PEER_STORE : PEER_LOAD);
      wait_flip();
      peer_wait($sformatf("round %0d", round));
      void'(sea_tb_report::check(
          !table_bit(PAGE),
          "dir_flip_same_page",
          $sformatf(
              "round %0d: page not in host bias after both flips", round)
      ));
    end

    // engines and the second agent on the page afterwards
    for (int unsigned i = 0; i < 8; i++) begin
      load_line(port_of(i), device_line(PAGE, i), item);
      store_line(port_of(i + 1), device_line(PAGE, 40 + i), random_line(), item);
      env.host.peer.start(device_line(PAGE, 56 + i), i % 3 ? PEER_STORE : PEER_LOAD);
      touch(device_line(PAGE, 56 + i));
      peer_wait("host requests after the flips");
    end
    finish();
  endtask
endclass

// dir_flip_same_page's race with a software flip to device bias of the device-bias page,
// which has nothing to do: the host access must still be answered only under host bias
class sea_test_dir_flip_same_bias extends sea_test_dir_flip_same_page;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    open_device_window();
    same_bias_rounds();
    finish();
  endtask
endclass

// A hint whose root node lies in a device-bias page: the walker's probe of the root misses on
// device memory and reads it directly, and the child it names is prefetched the same way.
class sea_test_dir_walker_devmem_probe extends sea_test_dir_walker_host_bias;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    logic [LINE_ADDR_W-1:0] root;
    logic [LINE_ADDR_W-1:0] child;
    logic [LINE_ADDR_W-1:0] line;
    sea_axi_item item;
    longint since;
    longint issued_before;
    longint issued_after;
    logic [31:0] misses_before;
    logic [31:0] misses_after;
    root  = device_line(0, 20);
    child = device_line(0, 41);
    for (int unsigned i = 0; i < 8; i++) begin
      devmem.write_word(device.offset_of(root) + 8 * i, i == 0 ? 64'({child, 6'd0}) : 64'd0);
      devmem.write_word(device.offset_of(child) + 8 * i, 64'd0);
    end
    env.model.init_line(root);
    env.model.init_line(child);
    touch(root);
    touch(child);

    open_device_window();
    walkers_on();
    env.wait_cycles(20);
    read_counter(REG_CNT_PF_ISSUED, issued_before);
    since = longint'(sea_tb_report::cycle);
    item  = hint_item(root, 1, 15);
    env.run_item(0, item);
    void'(sea_tb_report::check(
        item.bresp == 2'(RESP_OKAY),
        "dir_walker_devmem_probe",
        $sformatf(
            "hint answered %0d", item.bresp)
    ));
    for (int unsigned i = 0; i < 60; i++) begin
      env.wait_cycles(50);
      if (line_log.read_count(memory_line(child)) != 0) begin
        break;
      end
    end
    env.wait_cycles(300);
    read_counter(REG_CNT_PF_ISSUED, issued_after);

    // both nodes read once from device memory and never on the link
    void'(sea_tb_report::check(
        line_log.read_count(
            memory_line(root)
        ) == 1 && line_log.read_count(
            memory_line(child)
        ) == 1 && link_fetches(
            root, since
        ) == 0 && link_fetches(
            child, since
        ) == 0,
        "dir_walker_devmem_probe",
        $sformatf(
            "root %0d and child %0d device memory reads, %0d and %0d link requests",
            line_log.read_count(memory_line(root)),
            line_log.read_count(memory_line(child)),
            link_fetches(root, since),
            link_fetches(child, since))
    ));
    void'(sea_tb_report::check(
        issued_after - issued_before == 2,
        "dir_walker_devmem_probe",
        $sformatf(
            "CNT_PF_ISSUED rose by %0d for a root probe and a child prefetch",
            issued_after - issued_before)
    ));

    // both lines present: loads hit and return device memory's values
    env.apb.read_ok(REG_CNT_MISS, misses_before);
    load_line(0, root, item);
    load_line(0, child, item);
    env.wait_cycles(4);
    env.apb.read_ok(REG_CNT_MISS, misses_after);
    void'(sea_tb_report::check(
        misses_after == misses_before,
        "dir_walker_devmem_probe",
        $sformatf(
            "%0d misses on the walked lines", misses_after - misses_before)
    ));

    // a host memory line shared with the second agent, so the coherence checker has a line
    line = fresh_line(11, 0);
    env.model.init_line(line);
    store_line(0, line, random_line(), item);
    env.host.peer.start(line, PEER_LOAD);
    repeat (4000) begin
      if (env.host.peer.outstanding() == 0) begin
        break;
      end
      env.wait_cycles(1);
    end
    finish();
  endtask
endclass

// A faulty home snoops device-bias lines that the device holds only in a victim entry, while a
// clean-invalidate's device memory write waits for its response. Each snoop is answered RspI,
// logged as one ERR_PROTOCOL event, and the write still lands with the line's data.
class sea_test_dir_snoop_device_victim extends sea_test_dmaint_base;
  localparam int unsigned SLOW_WRITE = 800;

  sea_home_faults faults;
  sea_protocol_log log;

  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
    initial_bias = 8'b0000_0001;
    faults = env.host.attach_faults();
    log = new(env, "dir_snoop_device_victim");
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
    env.host.home.snoop_race_percent = 0;
  endfunction

  task clean_invalidate(logic [LINE_ADDR_W-1:0] line);
    logic [AXI_ADDR_W-1:0] address;
    address = {line, 6'd0};
    env.apb.write_ok(REG_MAINT_ADDR_LO, address[31:0]);
    env.apb.write_ok(REG_MAINT_ADDR_HI, 32'(address[47:32]));
    env.apb.write_ok(REG_MAINT_LINES, 32'd1);
    env.apb.write_ok(REG_MAINT_CMD, 32'h8000_0003);
  endtask

  task wait_maint_done();
    logic [31:0] status;
    repeat (20000 / 8) begin
      env.apb.read_ok(REG_MAINT_STATUS, status);
      if (status[1]) begin
        void'(sea_tb_report::check(
            !status[2], "dir_snoop_device_victim", "clean-invalidate refused"
        ));
        env.apb.write_ok(REG_MAINT_STATUS, 32'h6);
        return;
      end
      env.wait_cycles(8);
    end
    sea_tb_report::error("dir_snoop_device_victim", "clean-invalidate did not finish");
  endtask

  virtual task body();
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    longint since;
    int index;
    open_device_window();
    for (int unsigned round = 0; round < 2; round++) begin
      line = device_line(0, 12 + round);
      store_line(0, line, random_line(), item);
      env.wait_cycles(20);
      log.clear();
      devmem.write_latency = SLOW_WRITE;
      clean_invalidate(line);

      // the line's write is out and waits for its response, so only the victim entry holds it
      repeat (2000) begin
        if (line_log.write_count(memory_line(line)) != 0) begin
          break;
        end
        env.wait_cycles(1);
      end
      void'(sea_tb_report::check(
          line_log.write_count(memory_line(line)) == 1,
          "dir_snoop_device_victim",
          $sformatf(
              "clean-invalidate wrote line 0x%0h %0d times", line, line_log.write_count(
              memory_line(line)))
      ));
      env.wait_cycles(20);
      since = longint'(sea_tb_report::cycle);
      void'(sea_tb_report::check(
          faults.stray_snoop(line, round == 0 ? SNP_INV : SNP_SHARED),
          "dir_snoop_device_victim",
          "no snoop id free"
      ));
      sea_test_steps::wait_snoop(env, line, since, 400, index);
      void'(sea_tb_report::check(
          index >= 0 && env.watch.snoops[index].answer == SRSP_I && devmem.writes.size() != 0,
          "dir_snoop_device_victim",
          $sformatf(
              "snoop to a device-bias victim: answer %s, expected RspI while the write waits",
              index >= 0 ? snoop_response_name(
                  env.watch.snoops[index].answer
              ) : "none")
      ));
      log.expect_events(1, env.bank_of(line), 1'b0, "snoop to a device-bias victim entry");

      // the write lands, the command ends and the line reloads from device memory
      wait_maint_done();
      devmem.write_latency = LATENCY;
      load_line(0, line, item);
    end
    finish();
  endtask
endclass

// A snoop whose victim entry is freed by its WbAck while the snoop is in the tag pipeline. In
// each round a modified line is evicted, the home holds its WbAck, and the second agent's
// store snoops the line a few cycles before the WbAck leaves, swept over the rounds. Every
// snoop is answered within the bound with data or without, and the data matches the model.
class sea_test_dir_snoop_entry_stale extends sea_test_base;
  localparam int unsigned ROUNDS = 24;
  localparam int unsigned WRITEBACK_HOLD = 300;
  // the first fill round's snoop leaves this many cycles before the grant
  localparam int FILL_LEAD = 12;

  sea_home_faults faults;
  bit traffic_running;
  bit traffic_active;
  sea_axi_item traffic_items[$];

  function new(sea_tb_env env);
    super.new(env);
    budget = 600000;
    faults = env.host.attach_faults();
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
    env.host.home.snoop_race_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.writeback_delay = WRITEBACK_HOLD;
  endfunction

  function int dirty_evict(logic [LINE_ADDR_W-1:0] line, longint since);
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since &&
          env.watch.requests[i].op == DREQ_DIRTY_EVICT) begin
        return i;
      end
    end
    return -1;
  endfunction

  // A load miss granted after the fixed host latency, and a snoop from the home a swept number
  // of cycles before or after the grant, so the snoop meets the MSHR as it is granted and the
  // fill entry as it installs. The home keeps its rules (GrantPending as the snoop leaves).
  task fill_rounds();
    for (int round = 0; round < ROUNDS; round++) begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      int request_index;
      int snoop_index;
      longint since;
      longint snoop_at;
      line  = env.conflict_line(0, round % sea_tb_cfg::banks, (40 + round) % sea_tb_cfg::sets());
      env.model.init_line(line);
      touch(line);
      since = longint'(sea_tb_report::cycle);
      item  = env.load_item({line, 6'd0}, 2);
      env.masters[port_of(round)].post(item);
      request_index = -1;
      repeat (2000) begin
        foreach (env.watch.requests[i]) begin
          if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since) begin
            request_index = i;
          end
        end
        if (request_index >= 0) begin
          break;
        end
        env.wait_cycles(1);
      end
      if (request_index < 0) begin
        sea_tb_report::error("dir_snoop_entry_stale", $sformatf(
                             "fill round %0d: no request for line 0x%0h", round, line));
        continue;
      end
      snoop_at = env.watch.requests[request_index].cycle + longint'(env.host.home.latency) -
          FILL_LEAD + round;
      while (longint'(sea_tb_report::cycle) < snoop_at) begin
        env.wait_cycles(1);
      end
      since = longint'(sea_tb_report::cycle);
      void'(sea_tb_report::check(
          faults.stray_snoop(line, round % 2 ? SNP_SHARED : SNP_INV),
          "dir_snoop_entry_stale",
          "no snoop id free"
      ));
      sea_test_steps::wait_snoop(env, line, since, 2000, snoop_index);
      void'(sea_tb_report::check(
          snoop_index >= 0 && env.watch.snoops[snoop_index].answer inside {SRSP_I, SRSP_S},
          "dir_snoop_entry_stale",
          $sformatf(
              "fill round %0d: snoop of a clean fill not answered RspI or RspS", round)
      ));
      item.wait_done();
    end
  endtask

  // partial-store hits to other lines of a bank from every port, each a read-modify-write that
  // takes the data array twice, so snoops move through the pipeline with stalls
  task bank_traffic(int unsigned bank);
    int unsigned count;
    count = 0;
    traffic_active = 1'b1;
    while (traffic_running) begin
      logic [LINE_ADDR_W-1:0] line;
      sea_axi_item item;
      line = env.conflict_line(200 + count % 4, bank, 100 + count % 4);
      env.model.init_line(line);
      touch(line);
      item = env.store_item({line, 6'(count % 2 * 32)}, random_beat(), 32'h0000_0070);
      env.masters[port_of(count)].post(item);
      traffic_items.push_back(item);
      count++;
      env.wait_cycles(2);
    end
    traffic_active = 1'b0;
  endtask

  virtual task body();
    int unsigned forwarded;
    int unsigned answered_empty;
    victim_rounds(1'b0, 8, forwarded, answered_empty);
    victim_rounds(1'b1, 140, forwarded, answered_empty);
    fill_rounds();
    sea_tb_report::info("dir_snoop_entry_stale", $sformatf(
                        "%0d snoops met the victim entry, %0d found the line gone", forwarded,
                        answered_empty));
    void'(sea_tb_report::check(
        forwarded != 0 && forwarded + answered_empty <= 2 * ROUNDS,
        "dir_snoop_entry_stale",
        $sformatf(
            "%0d of %0d snoops forwarded the victim's data", forwarded, 2 * ROUNDS)
    ));
    env.final_readback(touched);
  endtask

  task victim_rounds(bit busy_bank, int unsigned first_set, inout int unsigned forwarded,
                     inout int unsigned answered_empty);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      sea_axi_item item;
      sea_axi_item loads[$];
      logic [LINE_ADDR_W-1:0] line;
      int unsigned bank;
      int unsigned set;
      int evict_index;
      int snoop_index;
      longint since;
      longint snoop_at;
      bank  = round % sea_tb_cfg::banks;
      set   = (first_set + round) % sea_tb_cfg::sets();
      line  = env.conflict_line(0, bank, set);
      env.model.init_line(line);
      since = longint'(sea_tb_report::cycle);
      store_line(port_of(round), line, random_line(), item);

      // misses to the set until the line leaves as a DirtyEvict
      evict_index = -1;
      for (int unsigned k = 1; k <= 3 * sea_tb_cfg::ways && evict_index < 0; k++) begin
        logic [LINE_ADDR_W-1:0] other;
        other = env.conflict_line(k + 40 * round, bank, set);
        env.model.init_line(other);
        touch(other);
        item = env.load_item({other, 6'd0}, 2);
        env.masters[port_of(round)].post(item);
        loads.push_back(item);
        while (!item.done && evict_index < 0) begin
          env.wait_cycles(1);
          evict_index = dirty_evict(line, since);
        end
      end
      if (evict_index < 0) begin
        sea_tb_report::error("dir_snoop_entry_stale", $sformatf(
                             "round %0d: line 0x%0h not evicted", round, line));
        continue;
      end

      // the home sends the WbAck WRITEBACK_HOLD cycles after the DirtyEvict; the snoop leaves
      // the round's number of cycles ahead of it
      snoop_at = env.watch.requests[evict_index].cycle + WRITEBACK_HOLD - 2 - round;
      while (longint'(sea_tb_report::cycle) < snoop_at) begin
        env.wait_cycles(1);
      end
      traffic_running = busy_bank;
      if (busy_bank) begin
        fork
          bank_traffic(bank);
        join_none
        env.wait_cycles(8);
      end
      since = longint'(sea_tb_report::cycle);
      env.host.peer.start(line, PEER_STORE);
      touch(line);
      sea_test_steps::wait_snoop(env, line, since, 2000, snoop_index);
      traffic_running = 1'b0;
      while (traffic_active) begin
        env.wait_cycles(1);
      end
      if (snoop_index >= 0) begin
        if (env.watch.snoops[snoop_index].answer == SRSP_I_FWD_M) begin
          forwarded++;
        end else begin
          answered_empty++;
        end
      end
      repeat (4000) begin
        if (env.host.peer.outstanding() == 0) begin
          break;
        end
        env.wait_cycles(1);
      end
      foreach (loads[i]) begin
        loads[i].wait_done();
      end
      foreach (traffic_items[i]) begin
        traffic_items[i].wait_done();
      end
      traffic_items.delete();
    end
  endtask
endclass
