// initial image: device window lines from the device memory model, the rest from the home
class sea_dbuild_source extends sea_mem_source;
  sea_home_model   home;
  sea_home_device  device;
  sea_devmem_model devmem;

  function new(sea_home_model home, sea_home_device device, sea_devmem_model devmem);
    this.home   = home;
    this.device = device;
    this.devmem = devmem;
  endfunction

  virtual function logic [LINE_W-1:0] initial_line(logic [LINE_ADDR_W-1:0] line);
    if (device.owns(line)) begin
      return devmem.read_line(devmem_line_t'(device.offset_of(line) >> 6));
    end
    return home.read_memory(line);
  endfunction
endclass

// device window, bias table, flips and the device memory model for the D build
virtual class sea_test_dbuild_base extends sea_test_base;

  // device window: eight pages at 8 GiB, table at 1 MiB into device memory
  localparam logic [PAGE_W-1:0] DEV_BASE = PAGE_W'(36'h20_0000);
  localparam int unsigned DEV_PAGES = 8;
  localparam longint unsigned TABLE_OFFSET = 64'h10_0000;
  localparam int unsigned LATENCY = 40;

  sea_devmem_model devmem;
  sea_home_device device;
  sea_devmem_bias_observer observer;
  sea_dbuild_source dbuild_source;
  bit [DEV_PAGES-1:0] initial_bias;

  function new(sea_tb_env env);
    super.new(env);
    devmem   = new(sea_tb_vifs::devmem, env.seed);
    device   = env.host.attach_device(DEV_BASE, DEV_BASE + DEV_PAGES, TABLE_OFFSET);
    observer = new(device);
    devmem.observers.push_back(observer);
    dbuild_source = new(env.host.home, device, devmem);
    env.model.source = dbuild_source;

    // the model's one window spans the host window and the device window, and the tests
    // touch nothing between them
    env.model.window_limit = DEV_BASE + DEV_PAGES;
  endfunction

  // software writes the table before it opens the device window
  task open_device_window();
    bit slverr;
    devmem.write_word(TABLE_OFFSET, 64'(initial_bias));
    for (int page = 0; page < DEV_PAGES; page++) begin
      device.set_table(DEV_BASE + page, initial_bias[page]);
    end
    fork
      devmem.run();
    join_none
    env.apb.write(REG_BIAS_BASE_LO, 32'(TABLE_OFFSET), slverr);
    env.apb.write(REG_BIAS_BASE_HI, 32'(TABLE_OFFSET >> 32), slverr);
    env.apb.write(REG_DEV_BASE_LO, 32'(DEV_BASE), slverr);
    env.apb.write(REG_DEV_BASE_HI, 32'(DEV_BASE >> 32), slverr);
    env.apb.write(REG_DEV_LIMIT_LO, 32'(DEV_BASE + DEV_PAGES), slverr);
    env.apb.write(REG_DEV_LIMIT_HI, 32'((DEV_BASE + DEV_PAGES) >> 32), slverr);
    void'(sea_tb_report::check(!slverr, "dbuild", "device window registers answered PSLVERR"));
  endtask

  function logic [LINE_ADDR_W-1:0] device_line(int unsigned page, int unsigned index);
    return (LINE_ADDR_W'(DEV_BASE + page) << 6) + LINE_ADDR_W'(index);
  endfunction

  // software flip; returns the cycle of the FLIP_CMD write
  task flip(int unsigned page, bit device_bias, output longint started);
    bit slverr;
    env.apb.write(REG_FLIP_PAGE_LO, 32'(DEV_BASE + page), slverr);
    env.apb.write(REG_FLIP_PAGE_HI, 32'((DEV_BASE + page) >> 32), slverr);
    env.apb.write(REG_FLIP_CMD, {1'b1, 30'd0, device_bias}, slverr);
    started = longint'(sea_tb_report::cycle);
    void'(sea_tb_report::check(!slverr, "dbuild", "FLIP_CMD answered PSLVERR"));
  endtask

  task wait_flip(int unsigned timeout_cycles = 20000);
    logic [31:0] status;
    bit slverr;
    repeat (timeout_cycles / 8) begin
      env.apb.read(REG_FLIP_STATUS, status, slverr);
      if (status[1]) begin
        void'(sea_tb_report::check(!status[2], "dbuild", "flip command refused"));
        env.apb.write(REG_FLIP_STATUS, 32'h6, slverr);
        return;
      end
      env.wait_cycles(8);
    end
    sea_tb_report::error("dbuild", "software flip did not finish");
  endtask

  function bit table_bit(int unsigned page);
    return devmem.read_word(TABLE_OFFSET + 8 * (page / 64)) [page%64];
  endfunction

  // every device window line the test touched, in device memory, against the model
  task check_device_image();
    env.quiesce();
    foreach (touched[i]) begin
      if (device.owns(
              touched[i]
          ) && !devmem.line_poisoned(
              devmem_line_t'(device.offset_of(touched[i]) >> 6)
          )) begin
        env.model.check_image(touched[i], devmem.read_line(
                              devmem_line_t'(device.offset_of(touched[i]) >> 6)), "device memory");
      end
    end
  endtask

  task finish();
    env.final_readback(touched);
    check_device_image();
    devmem.final_report();
    sea_tb_report::info("devmem", devmem.statistics());
    void'(sea_tb_report::check(
        devmem.violations == 0 && device.violations == 0,
        "dbuild",
        "device memory or bias checks failed"
    ));
  endtask

endclass

// a snoop right behind a grant of a host-bias line: the grant carries data read by HostRd
class sea_test_dir_host_bias_grant extends sea_test_dbuild_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.host.home.snoop_race_percent = 100;
    env.host.peer.issue_percent = 0;
  endfunction

  virtual task body();
    sea_axi_item item;
    int unsigned grants_before;
    open_device_window();
    grants_before = device.read_grants;
    for (int unsigned i = 0; i < 16; i++) begin
      if (i % 2 == 0) begin
        load_line(port_of(i), device_line(0, i), item);
      end else begin
        store_line(port_of(i), device_line(0, i), random_line(), item);
      end
      void'(sea_tb_report::check(
          item.is_write_side() ? item.bresp == RESP_OKAY : item.rresp[0] == RESP_OKAY,
          "dir_host_bias_grant",
          $sformatf(
              "access %0d to a host-bias line did not get OKAY", i)
      ));
    end
    env.host.home.snoop_race_percent = 0;
    void'(sea_tb_report::check(
        device.read_grants - grants_before >= 16 && env.host.home.race_snoops >= 16,
        "dir_host_bias_grant",
        $sformatf(
            "%0d grants after HostRd, %0d raced snoops",
            device.read_grants - grants_before,
            env.host.home.race_snoops)
    ));
    finish();
  endtask
endclass

// flip to device bias while recall writes are slow and a host-bias miss waits for its HostRd
class sea_test_dir_flip_device_recall extends sea_test_dbuild_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    sea_axi_item item;
    sea_axi_item pending;
    longint started;
    int unsigned grants_before;
    open_device_window();

    // the peer holds modified lines of page 1, the engines hold others
    for (int unsigned i = 0; i < 8; i++) begin
      env.host.peer.start(device_line(1, i), PEER_STORE);
      touch(device_line(1, i));
    end
    env.wait_cycles(2000);
    for (int unsigned i = 8; i < 16; i++) begin
      load_line(port_of(i), device_line(1, i), item);
    end

    // recall writes answered late; a miss is in flight as the flip starts
    devmem.write_latency = 300;
    pending = env.load_item({device_line(1, 20), 6'd0}, 2);
    env.masters[0].post(pending);
    touch(device_line(1, 20));
    grants_before = device.bias_grants;
    flip(1, 1'b1, started);
    pending.wait_done();
    wait_flip();
    devmem.write_latency = LATENCY;
    void'(sea_tb_report::check(
        device.bias_grants == grants_before + 1 && table_bit(
            1
        ),
        "dir_flip_device_recall",
        "no BiasGrant or table bit after the flip"
    ));

    // device bias now: engine loads see the recalled data
    for (int unsigned i = 0; i < 16; i++) begin
      load_line(port_of(i), device_line(1, i), item);
    end
    finish();
  endtask
endclass

// flip to host bias while device-bias misses to the page are outstanding
class sea_test_dir_flip_host_misses extends sea_test_dbuild_base;
  function new(sea_tb_env env);
    super.new(env);
    initial_bias = 8'b0000_0100;
  endfunction

  virtual task body();
    sea_axi_item items[$];
    sea_axi_item item;
    longint started;
    open_device_window();
    devmem.read_latency = 200;
    for (int unsigned i = 0; i < 12; i++) begin
      if (i % 3 == 0) begin
        item = env.store_item({device_line(2, i), 6'd0}, random_beat());
      end else begin
        item = env.load_item({device_line(2, i), 6'd0}, 2);
      end
      env.masters[port_of(i)].post(item);
      items.push_back(item);
      touch(device_line(2, i));
    end
    env.wait_cycles(20);
    flip(2, 1'b0, started);
    foreach (items[i]) begin
      items[i].wait_done();
    end
    wait_flip();
    devmem.read_latency = LATENCY;
    void'(sea_tb_report::check(
        !table_bit(2), "dir_flip_host_misses", "table still shows device bias"
    ));

    // the peer reads the lines through HostRd and sees the engine stores
    for (int unsigned i = 0; i < 12; i++) begin
      env.host.peer.start(device_line(2, i), PEER_LOAD);
    end
    finish();
  endtask
endclass

// a software flip to device bias waits for BiasGrant while host requests to other
// device-bias pages flip them and proceed
class sea_test_dir_flip_parking extends sea_test_dbuild_base;
  function new(sea_tb_env env);
    super.new(env);
    initial_bias = 8'b0011_0000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
  endfunction

  virtual task body();
    longint started;
    longint unsigned waited;
    open_device_window();
    device.bias_grant_delay = 3000;
    flip(3, 1'b1, started);
    env.wait_cycles(100);
    for (int unsigned i = 0; i < 8; i++) begin
      env.host.peer.start(device_line(4 + i % 2, i), i % 2 ? PEER_STORE : PEER_LOAD);
      touch(device_line(4 + i % 2, i));
    end

    // the peer's requests finish long before the held BiasGrant
    repeat (2500) begin
      env.wait_cycles(1);
      if (env.host.peer.outstanding() == 0) begin
        break;
      end
    end
    waited = longint'(sea_tb_report::cycle) - started;
    void'(sea_tb_report::check(
        env.host.peer.outstanding() == 0 && device.bias_grants == 0,
        "dir_flip_parking",
        $sformatf(
            "host requests to other pages still waiting %0d cycles into the software flip", waited)
    ));
    void'(sea_tb_report::check(
        !table_bit(
            4
        ) && !table_bit(
            5
        ),
        "dir_flip_parking",
        "pages 4 and 5 did not flip to host bias"
    ));
    wait_flip();
    device.bias_grant_delay = 0;
    finish();
  endtask
endclass

// a SnpInv takes a victim's data: an unsent victim write is cancelled, a sent one holds the
// HostWr until its response, with the memory answering writes out of order
class sea_test_dir_victim_hostwr extends sea_test_dbuild_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
  endfunction

  virtual task body();
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    open_device_window();
    devmem.extra_percent = 50;
    devmem.extra_max = 200;
    for (int unsigned round = 0; round < 8; round++) begin
      line = device_line(6, round);
      store_line(0, line, random_line(), item);

      // evict it with conflicting misses, then the peer takes it at once
      devmem.ready_percent = round % 2 ? '{100, 100, 100} : '{10, 10, 100};
      for (int unsigned i = 0; i < sea_tb_cfg::ways; i++) begin
        item = env.load_item({line + LINE_ADDR_W'((i + 1) * sea_tb_cfg::sets() * sea_tb_cfg::banks),
                              6'd0}, 2);
        env.masters[1].post(item);
      end
      env.host.peer.start(line, PEER_STORE);
      env.wait_ports_idle();
      devmem.ready_percent = '{100, 100, 100};
    end
    env.host.drain();
    finish();
  endtask
endclass

// error responses and poison on the master, and a bias table read error
class sea_test_dir_devmem_errors extends sea_test_dbuild_base;
  function new(sea_tb_env env);
    super.new(env);
    initial_bias = 8'b1000_0001;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
  endfunction

  virtual task body();
    sea_axi_item item;
    int unsigned poisoned_before;
    open_device_window();

    // device-bias fills: error response and poisoned data both give SLVERR
    devmem.inject_error(devmem_line_t'(device.offset_of(device_line(0, 1)) >> 6), RESP_SLVERR, 1'b1,
                        1'b0, 1);
    devmem.inject_read_poison(devmem_line_t'(device.offset_of(device_line(0, 2)) >> 6));
    load_line(0, device_line(0, 1), item);
    void'(sea_tb_report::check(
        item.rresp[0] == RESP_SLVERR,
        "dir_devmem_errors",
        "fill with an error response did not give SLVERR"
    ));
    load_line(0, device_line(0, 2), item);
    void'(sea_tb_report::check(
        item.rresp[0] == RESP_SLVERR,
        "dir_devmem_errors",
        "fill with poisoned data did not give SLVERR"
    ));
    expect_error_record(ERR_POISON, device_line(0, 1), "device memory fill error");
    clear_error_log();

    // HostRd of a line whose read fails comes back poisoned
    poisoned_before = env.host.peer.poisoned_loads;
    devmem.inject_error(devmem_line_t'(device.offset_of(device_line(7, 3)) >> 6), RESP_DECERR, 1'b1,
                        1'b0, 1);
    env.host.peer.start(device_line(7, 3), PEER_LOAD);
    env.host.drain();
    void'(sea_tb_report::check(
        env.host.peer.poisoned_loads == poisoned_before + 1,
        "dir_devmem_errors",
        "HostRd with DECERR was not poisoned"
    ));

    // a write error on a dirty victim is logged
    devmem.inject_error(devmem_line_t'(device.offset_of(device_line(0, 4)) >> 6), RESP_SLVERR, 1'b0,
                        1'b1, 1);
    store_line(0, device_line(0, 4), random_line(), item);
    for (int unsigned i = 0; i < sea_tb_cfg::ways; i++) begin
      load_line(0, device_line(0, 4
                ) + LINE_ADDR_W'((i + 1) * sea_tb_cfg::sets() * sea_tb_cfg::banks), item);
    end
    env.wait_cycles(500);

    // the table read fails: device misses go to the home, host requests are served
    devmem.write_word(TABLE_OFFSET, 64'h80);
    device.table_error_pages[DEV_BASE+7] = 1'b1;
    devmem.inject_error(devmem_line_t'(TABLE_OFFSET >> 6), RESP_SLVERR, 1'b1, 1'b0, 1);
    open_device_window();
    load_line(0, device_line(7, 9), item);
    expect_error_record(ERR_BIAS_TABLE, '0, "bias table read error");
    finish();
  endtask
endclass

// host and engine traffic to the same pages, a flip forced every 200 to 500 cycles
class sea_test_rnd_bias extends sea_test_dbuild_base;
  int unsigned operations = 3000;
  sea_traffic  traffic;

  function new(sea_tb_env env);
    super.new(env);
    budget = 1000000;
    initial_bias = 8'b0101_0101;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    home.fixed_latency = 1'b0;
    home.delay_max = '{150, 40, 150, 40};
    home.retry_percent = 5;
    home.snoop_race_percent = 10;
    env.host.peer.issue_percent = 12;
    devmem.extra_percent = 30;
    devmem.extra_max = 60;
    devmem.ready_percent = '{70, 70, 70};
    foreach (env.masters[p]) begin
      env.masters[p].rready_pct = 70;
      env.masters[p].bready_pct = 70;
    end
  endfunction

  task flipper(ref bit running);
    longint started;
    int unsigned page;
    while (running) begin
      env.wait_cycles($urandom_range(500, 200));
      page = $urandom_range(DEV_PAGES - 1);
      flip(page, !table_bit(page), started);
      wait_flip();
    end
  endtask

  virtual task body();
    bit running;
    open_device_window();
    traffic = new(env);
    for (int unsigned page = 0; page < 4; page++) begin
      for (int unsigned i = 0; i < 6; i++) begin
        traffic.lines.push_back(device_line(page, i * 11 % 64));
      end
    end
    for (int unsigned i = 0; i < 6; i++) begin
      traffic.lines.push_back(env.contiguous_line(i));
    end
    foreach (traffic.lines[i]) begin
      env.model.init_line(traffic.lines[i]);
      touch(traffic.lines[i]);
    end
    env.host.peer.set_pool(traffic.lines);
    running = 1'b1;
    fork
      flipper(running);
    join_none
    traffic.run(operations);
    running = 1'b0;
    finish();
    void'(sea_tb_report::check(
        device.bias_grants > 3 && device.host_reads > 100 && env.model.loads_checked > operations / 4,
        "rnd_bias",
        $sformatf(
            "thin run: %0d BiasGrant, %0d HostRd, %0d loads checked",
            device.bias_grants,
            device.host_reads,
            env.model.loads_checked)
    ));
  endtask
endclass

// flip time of a page with no misses in flight, under a snoop flood, against T_flip
class sea_test_perf_flip_bound extends sea_test_dbuild_base;
  int unsigned flips = 6;

  function new(sea_tb_env env);
    super.new(env);
    initial_bias = 8'b1111_1111;
  endfunction

  // the bound of the interface specification, with L_r = L_w = 40 and an always-ready memory
  function longint unsigned flip_bound();
    int unsigned banks;
    banks = sea_tb_cfg::banks;
    return (LATENCY + 8) + ((4 * ((64 + banks - 1) / banks) > 64) ?
                            4 * ((64 + banks - 1) / banks) : 64) + 16 +
        ((64 + 8 * banks - 1) / (8 * banks) + 1) * (LATENCY + 8 * banks + 8) + (LATENCY + 8);
  endfunction

  virtual task body();
    sea_axi_item item;
    longint started;
    longint unsigned worst;
    open_device_window();
    env.host.peer.issue_percent = 40;
    for (int unsigned round = 0; round < flips; round++) begin
      // dirty every line of the page, then let the misses drain
      for (int unsigned i = 0; i < 64; i++) begin
        item = env.store_item({device_line(round, i), 6'd0}, random_beat());
        env.masters[port_of(i)].post(item);
        touch(device_line(round, i));
      end
      env.wait_ports_idle();
      flip(round, 1'b0, started);

      // the table write takes effect as its response is presented, the flip's last step
      while (table_bit(
          round
      )) begin
        env.wait_cycles(1);
      end
      worst = longint'(sea_tb_report::cycle) - started > worst ?
          longint'(sea_tb_report::cycle) - started : worst;
      wait_flip();
    end
    figure("flip_to_host_worst", real'(worst), "cycles");
    figure("flip_bound", real'(flip_bound()), "cycles");
    void'(sea_tb_report::check(
        worst <= flip_bound(),
        "perf_flip_bound",
        $sformatf(
            "flip took %0d cycles, bound %0d", worst, flip_bound())
    ));
    finish();
  endtask
endclass
