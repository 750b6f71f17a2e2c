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

// a line read back poisoned or with an error response, or written poisoned, may be poisoned
// in the cache from then on
class sea_devmem_poison_observer extends sea_devmem_observer;
  sea_ref_model   model;
  sea_home_device device;

  function new(sea_ref_model model, sea_home_device device);
    this.model  = model;
    this.device = device;
  endfunction

  virtual function void devmem_event(devmem_event_t item);
    longint unsigned offset;
    offset = longint'(item.line) << 6;
    if (device.table_line(offset)) begin
      return;
    end
    if ((item.kind == DEVMEM_READ_DONE && (item.poison || item.response != RESP_OKAY)) ||
        (item.kind == DEVMEM_WRITE_ISSUED && item.poison)) begin
      model.line_poisoned[device.line_of_offset(offset)] = 1'b1;
    end
  endfunction
endclass

// device window, bias table, flips and the device memory model for the D build
virtual class sea_test_dbuild_base extends sea_test_base;

  // device window: eight pages at 8 GiB, table at 1 MiB into device memory
  localparam logic [PAGE_W-1:0] DEV_BASE = PAGE_W'(36'h20_0000);
  localparam int unsigned DEV_PAGES = 8;
  localparam longint unsigned TABLE_OFFSET = 64'h10_0000;
  localparam int unsigned LATENCY = 40;
  // HOST_SLOTS and READ_SLOTS of the interface specification
  localparam int unsigned HOST_REQUEST_SLOTS = 8;
  localparam int unsigned READ_STAGE_SLOTS = 32;
  // flip operations a bank takes before a waiting maintenance operation
  localparam int unsigned FLIP_RUN = 4;

  sea_devmem_model devmem;
  sea_home_device device;
  sea_devmem_bias_observer observer;
  sea_devmem_poison_observer poison_observer;
  sea_dbuild_source dbuild_source;
  bit [DEV_PAGES-1:0] initial_bias;

  function new(sea_tb_env env);
    super.new(env);
    devmem = sea_devmem_vifs::model;
    if (devmem == null) begin
      sea_tb_report::error("dbuild", "a device memory test runs in a build without device memory");
      devmem = new(sea_devmem_vifs::devmem, env.seed);
    end
    device   = env.host.attach_device(DEV_BASE, DEV_BASE + DEV_PAGES, TABLE_OFFSET);
    observer = new(device);
    devmem.observers.push_back(observer);
    poison_observer = new(env.model, device);
    devmem.observers.push_back(poison_observer);
    dbuild_source = new(env.host.home, device, devmem);
    env.model.source = dbuild_source;

    // the model's one window spans the host window and the device window, and the tests
    // touch nothing between them
    env.model.window_limit = DEV_BASE + DEV_PAGES;
  endfunction

  // a host memory line in the same bank and set as a device memory line, for evictions
  function logic [LINE_ADDR_W-1:0] host_conflict(logic [LINE_ADDR_W-1:0] line, int unsigned index);
    longint unsigned span;
    span = longint'(sea_tb_cfg::sets()) * sea_tb_cfg::banks;
    return env.pool_base[AXI_ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(64'(index + 1) * span) +
        LINE_ADDR_W'(longint'(line) % span);
  endfunction

  // dirty line in the cache, then evicted by misses to host memory lines of its set
  task evict(int unsigned port, logic [LINE_ADDR_W-1:0] line);
    sea_axi_item items[$];
    sea_axi_item item;
    for (int unsigned i = 0; i < sea_tb_cfg::ways + 1; i++) begin
      env.model.init_line(host_conflict(line, i));
      item = env.load_item({host_conflict(line, i), 6'd0}, 2);
      env.masters[port].post(item);
      items.push_back(item);
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end
  endtask

  // software writes the table before it opens the device window
  task open_device_window();
    bit slverr;
    if (!sea_tb_cfg::device_mem) begin
      sea_tb_report::error("dbuild", "a device memory test runs in a build without device memory");
    end
    devmem.write_word(TABLE_OFFSET, 64'(initial_bias));
    for (int page = 0; page < DEV_PAGES; page++) begin
      device.set_table(DEV_BASE + page, initial_bias[page]);
    end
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

  // the interface specification's bounds (section Bounds); second takes the flush and writeback
  // terms twice, for a second flip at the same time
  function longint unsigned spec_flip_bound(int unsigned read_latency, int unsigned write_latency,
                                            int unsigned held_latency, bit second = 1'b0);
    longint unsigned banks;
    longint unsigned round;
    longint unsigned flush;
    longint unsigned writebacks;
    banks = sea_tb_cfg::banks;
    round = 8 * banks > 16 ? 8 * banks : 16;
    flush = 4 * ((64 + banks - 1) / banks + (64 + FLIP_RUN * banks - 1) / (FLIP_RUN * banks)) + 16;
    writebacks = ((64 + 8 * banks - 1) / (8 * banks)) * (write_latency + round + 8) +
        (held_latency + round + 8);
    if (second) begin
      flush = 2 * flush;
      writebacks = 2 * writebacks;
    end
    return longint'(read_latency + 16) + flush + writebacks + longint'(write_latency + 8);
  endfunction

  function longint unsigned spec_look_bound(int unsigned read_latency);
    return longint'(read_latency + 16) + HOST_REQUEST_SLOTS * (longint'(sea_tb_cfg::banks) + 3);
  endfunction

  function longint unsigned spec_host_bound(longint unsigned flip_bound,
                                            longint unsigned look_bound);
    return flip_bound + HOST_REQUEST_SLOTS * (look_bound + flip_bound);
  endfunction

  function longint unsigned spec_stage_bound();
    return 3 * longint'(sea_tb_cfg::mshrs) / sea_tb_cfg::banks + 2;
  endfunction

  function bit table_bit(int unsigned page);
    return devmem.read_word(TABLE_OFFSET + 8 * (page / 64)) [page%64];
  endfunction

  // every device window line the test touched, in device memory, against the model
  task check_device_image();
    env.quiesce();

    // the second agent writes its modified copies back, so device memory holds every write
    foreach (touched[i]) begin
      if (device.owns(touched[i]) && env.host.peer.state_of(touched[i]) == MESI_M) begin
        env.host.peer.recall(touched[i], 1'b0);
      end
    end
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
// home's later HostWr of the line until its response, with the memory answering out of order
class sea_test_dir_victim_hostwr extends sea_test_dbuild_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
  endfunction

  virtual task body();
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned writes_before;
    open_device_window();
    devmem.extra_percent = 50;
    devmem.extra_max = 200;
    for (int unsigned round = 0; round < 8; round++) begin
      line = device_line(6, round);
      store_line(0, line, random_line(), item);

      // the eviction's write and the peer's store meet; the peer then gives the line back
      devmem.ready_percent = round % 2 ? '{100, 100, 100} : '{10, 10, 100};
      fork
        evict(port_of(round + 1), line);
      join_none
      env.wait_cycles(round * 3);
      env.host.peer.start(line, PEER_STORE);
      while (env.host.peer.outstanding() != 0) begin
        env.wait_cycles(1);
      end
      writes_before = device.host_writes;
      env.host.peer.recall(line, 1'b1);
      env.wait_ports_idle();
      env.host.drain();
      env.host.peer.enabled = 1'b1;
      void'(sea_tb_report::check(
          device.host_writes > writes_before,
          "dir_victim_hostwr",
          $sformatf(
              "round %0d: no HostWr after the peer gave the line back", round)
      ));
      devmem.ready_percent = '{100, 100, 100};
    end
    finish();
  endtask
endclass

// error responses and poison on the master, and a bias table read error
class sea_test_dir_devmem_errors extends sea_test_dbuild_base;
  function new(sea_tb_env env);
    super.new(env);
    initial_bias = 8'b1000_0001;
  endfunction

  // the slave here keeps the data of a write it answers with an error, so the line's final
  // value is defined; the specification leaves that value to the slave
  virtual function void configure();
    env.host.peer.issue_percent = 0;
    devmem.apply_failed_writes = 1'b1;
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
    expect_error_type('{ERR_DECODE, ERR_POISON}, 1'b1, device_line(0, 1),
                      "device memory fill error");
    clear_error_log();

    // HostRd of a line whose read fails comes back poisoned
    poisoned_before = env.host.peer.poisoned_loads;
    devmem.inject_error(devmem_line_t'(device.offset_of(device_line(7, 3)) >> 6), RESP_DECERR, 1'b1,
                        1'b0, 1);
    env.host.peer.start(device_line(7, 3), PEER_LOAD);
    env.host.drain();
    env.host.peer.enabled = 1'b1;
    void'(sea_tb_report::check(
        env.host.peer.poisoned_loads == poisoned_before + 1,
        "dir_devmem_errors",
        "HostRd with DECERR was not poisoned"
    ));
    expect_error_type('{ERR_DECODE}, 1'b0, '0, "HostRd read error");
    clear_error_log();

    // a write error on a dirty victim completes the write and is logged
    devmem.inject_error(devmem_line_t'(device.offset_of(device_line(0, 4)) >> 6), RESP_SLVERR, 1'b0,
                        1'b1, 1);
    store_line(0, device_line(0, 4), random_line(), item);
    evict(0, device_line(0, 4));
    env.wait_cycles(500);
    expect_error_type('{ERR_DECODE}, 1'b1, device_line(0, 4), "victim write error");
    clear_error_log();

    // the table read fails: a device miss to device-bias page 0 goes to the home as host bias;
    // rewriting the window base empties the bias cache
    device.table_error_pages[DEV_BASE+0] = 1'b1;
    devmem.inject_error(devmem_line_t'(TABLE_OFFSET >> 6), RESP_SLVERR, 1'b1, 1'b0, 1);
    env.apb.write_ok(REG_DEV_BASE_LO, 32'(DEV_BASE));
    load_line(0, device_line(0, 9), item);
    void'(sea_tb_report::check(
        item.rresp[0] == RESP_OKAY,
        "dir_devmem_errors",
        "a load whose bias table read failed did not get OKAY through the home"
    ));
    expect_error_type('{ERR_BIAS_TABLE}, 1'b0, '0, "bias table read error");
    finish();
  endtask

  // the first record's type is one of those given; its line is checked where asked
  task expect_error_type(err_type_e kinds[$], bit check_line, logic [LINE_ADDR_W-1:0] line,
                         string what);
    logic [31:0] status;
    logic [31:0] type_value;
    logic [31:0] address_low;
    logic [31:0] address_high;
    bit found;
    env.apb.read_ok(REG_ERR_STATUS, status);
    env.apb.read_ok(REG_ERR_TYPE, type_value);
    env.apb.read_ok(REG_ERR_ADDR_LO, address_low);
    env.apb.read_ok(REG_ERR_ADDR_HI, address_high);
    foreach (kinds[i]) begin
      found |= type_value[3:0] == kinds[i];
    end
    void'(sea_tb_report::check(
        status[0] && status[2] && found,
        "dir_devmem_errors",
        $sformatf(
            "%s: ERR_STATUS 0x%0h, ERR_TYPE %0d", what, status, type_value[3:0])
    ));
    if (check_line) begin
      void'(sea_tb_report::check(
          {address_high[15:0], address_low[31:6]} == line,
          "dir_devmem_errors",
          $sformatf(
              "%s: ERR_ADDR line 0x%0h, expected 0x%0h",
              what,
              {
                address_high[15:0], address_low[31:6]
              },
              line)
      ));
    end
  endtask
endclass

// host and engine traffic to the same pages, a flip forced every 200 to 500 cycles
class sea_test_rnd_bias extends sea_test_dbuild_base;
  int unsigned operations = 3000;
  sea_traffic  traffic;
  bit          flipping;
  int unsigned flips;

  // read and write queues of the device memory path (interface specification, Bounds)
  localparam int unsigned READ_QUEUE_DEPTH = 16;
  localparam int unsigned WRITE_QUEUE_DEPTH = 16;

  // bounded phase: lines streamed into one bank and the read data stage as the master sees it
  int unsigned stream_lines = 400;
  int unsigned stream_bank = 0;
  bit stage_watching;
  longint unsigned stage_wait_max;
  int unsigned stage_held;
  int unsigned stage_late;
  int unsigned phase_fills;
  int unsigned phase_host_reads;
  int unsigned phase_host_writes;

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
    host_bounds();
  endfunction

  // T_host with the latencies of this run's memory and home, a software flip of the request's
  // own page running beside it, and then the request's own service: its lookup, and for a
  // HostRd the read and every read slot at the read data stage, or for a HostWr a wait behind a
  // write to its line and its own write
  function void host_bounds();
    int unsigned read_latency;
    int unsigned write_latency;
    int unsigned held_latency;
    longint unsigned flip_bound;
    longint unsigned look_bound;
    longint unsigned host_bound;
    read_latency = devmem.read_latency + devmem.extra_max;
    write_latency = devmem.write_latency + devmem.extra_max;
    held_latency = env.host.home.delay_max[H2D_RSP] + 16;
    held_latency = held_latency > write_latency ? held_latency : write_latency;
    flip_bound = spec_flip_bound(read_latency, write_latency, held_latency, 1'b1);
    look_bound = spec_look_bound(read_latency);
    host_bound = spec_host_bound(flip_bound, look_bound) + flip_bound;
    device.host_read_bound = host_bound + look_bound + read_latency +
        READ_STAGE_SLOTS * spec_stage_bound() + 16;
    device.host_write_bound = host_bound + look_bound + 2 * write_latency + 16;
  endfunction

  // a host request to the page is in the device, so a host-triggered flip may run on it
  function bit host_busy(int unsigned page);
    foreach (device.requests[tag]) begin
      if (device.requests[tag].sent && device.page_of(
              device.requests[tag].line
          ) == DEV_BASE + page) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // pages of the pool only, both directions, the next flip once the last one is done; the
  // specification leaves a software flip of a page under a host-triggered flip open, so a
  // page with a host request in the device is passed over
  task flipper(ref bit running);
    longint started;
    int unsigned page;
    while (running) begin
      env.wait_cycles($urandom_range(500, 200));
      if (!running) begin
        break;
      end
      page = $urandom_range(3);
      for (int unsigned tries = 0; tries < 4 && host_busy(page); tries++) begin
        page = (page + 1) % 4;
      end
      flip(page, !table_bit(page), started);
      wait_flip();
      flips++;
    end
    flipping = 1'b0;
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
    running  = 1'b1;
    flipping = 1'b1;
    fork
      flipper(running);
    join_none
    traffic.run(operations);
    running = 1'b0;
    while (flipping) begin
      env.wait_cycles(1);
    end
    env.quiesce();
    figure("rnd_bias_host_read_worst", real'(device.host_read_max), "cycles");
    figure("rnd_bias_host_read_bound", real'(device.host_read_bound), "cycles");
    figure("rnd_bias_host_write_worst", real'(device.host_write_max), "cycles");
    figure("rnd_bias_host_write_bound", real'(device.host_write_bound), "cycles");
    void'(sea_tb_report::check(
        device.late_host_requests == 0,
        "rnd_bias",
        $sformatf(
            "%0d host requests past their bound", device.late_host_requests)
    ));
    bounded_phase();
    finish();
    void'(sea_tb_report::check(
        flips > 3 && device.bias_grants > 0 && device.host_reads > 100 &&
                               env.model.loads_checked > operations / 4,
        "rnd_bias",
        $sformatf(
            "thin run: %0d flips, %0d BiasGrant, %0d HostRd, %0d loads checked",
            flips,
            device.bias_grants,
            device.host_reads,
            env.model.loads_checked)
    ));
  endtask

  // the service bounds of a host request to a host-bias page that waits for no flip, from the
  // interface specification (Bounds), for a master that is always ready and answers reads in
  // order
  function longint unsigned spec_host_read_service(int unsigned read_latency,
                                                   int unsigned write_latency);
    longint unsigned stage;
    longint unsigned gap;
    longint unsigned ahead;
    longint unsigned writes;
    stage = spec_stage_bound();
    gap = (stage > read_latency ? stage : read_latency) + 1;
    ahead = HOST_REQUEST_SLOTS * (longint'(sea_tb_cfg::banks) + 2) + READ_QUEUE_DEPTH;
    writes = (WRITE_QUEUE_DEPTH + 1) * longint'(write_latency + 2);
    return spec_look_bound(
        read_latency
    ) + writes + ahead * gap + read_latency + READ_STAGE_SLOTS * stage + 16;
  endfunction

  function longint unsigned spec_host_write_service(int unsigned read_latency,
                                                    int unsigned write_latency);
    longint unsigned ahead;
    ahead = HOST_REQUEST_SLOTS * (longint'(sea_tb_cfg::banks) + 2) + WRITE_QUEUE_DEPTH + 1;
    return spec_look_bound(read_latency) + ahead * longint'(write_latency + 2) + 16;
  endfunction

  // every line that waited at the read data stage is taken within T_stage of the line before
  task watch_stage();
    virtual sea_devmem_tb_if vif;
    longint unsigned last_take;
    bit waited;
    bit seen;
    vif = devmem.vif;
    while (stage_watching) begin
      @(negedge env.ctrl.clk);
      if (vif.rvalid !== 1'b1) begin
        continue;
      end
      if (vif.rready !== 1'b1) begin
        waited = 1'b1;
        continue;
      end
      if (waited && seen) begin
        longint unsigned wait_cycles;
        wait_cycles = longint'(sea_tb_report::cycle) - last_take;
        stage_held++;
        stage_wait_max = wait_cycles > stage_wait_max ? wait_cycles : stage_wait_max;
        if (wait_cycles > spec_stage_bound()) begin
          stage_late++;
          sea_tb_report::error("read_stage", $sformatf(
                               "R of id %0d taken %0d cycles after the previous line, T_stage %0d",
                               vif.rid,
                               wait_cycles,
                               spec_stage_bound()
                               ));
        end
      end
      last_take = longint'(sea_tb_report::cycle);
      waited = 1'b0;
      seen = 1'b1;
    end
  endtask

  // host memory lines of one bank, one beat of each line, until stopped. a single-beat load
  // takes the port one cycle, so the port can ask for lines faster than the link brings them
  task stream(int unsigned port, ref bit running);
    int unsigned index;
    index = 4096 + port * 100000;
    while (running) begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      line = fresh_line(index, stream_bank);
      env.model.init_line(line);
      item = env.load_item({line, 6'd0}, 1);
      env.masters[port].post(item);
      index++;
    end
  endtask

  // link data streams into one bank while device-bias lines of that bank fill and the second
  // agent's loads and stores make HostRd and HostWr of host-bias pages. the master is always
  // ready with fixed latencies and returns reads in order, and no flip touches these pages
  task bounded_phase();
    bit streaming;
    logic [LINE_ADDR_W-1:0] host_lines[$];
    logic [LINE_ADDR_W-1:0] fill_lines[$];
    sea_axi_item fills[$];
    int unsigned reads_before;
    int unsigned writes_before;
    int unsigned fill_port;

    devmem.ready_percent = '{100, 100, 100};
    devmem.extra_percent = 0;
    devmem.reorder = 1'b0;
    device.host_read_bound = spec_host_read_service(devmem.read_latency, devmem.write_latency);
    device.host_write_bound = spec_host_write_service(devmem.read_latency, devmem.write_latency);
    foreach (env.masters[p]) begin
      env.masters[p].rready_pct = 100;
    end

    // pages 5 and 7 are in host bias and pages 4 and 6 in device bias, and no flip touches them
    for (int unsigned i = 0; i < 16; i++) begin
      host_lines.push_back(device_line(5, i * 4));
      host_lines.push_back(device_line(7, i * 4 + 1));
    end
    foreach (host_lines[i]) begin
      env.model.init_line(host_lines[i]);
      touch(host_lines[i]);
    end
    for (int unsigned i = stream_bank; i < 64; i += sea_tb_cfg::banks) begin
      fill_lines.push_back(device_line(4, i));
      fill_lines.push_back(device_line(6, i));
    end
    foreach (fill_lines[i]) begin
      env.model.init_line(fill_lines[i]);
      touch(fill_lines[i]);
    end

    reads_before = device.host_reads;
    writes_before = device.host_writes;
    device.host_read_max = 0;
    device.host_write_max = 0;
    device.late_host_requests = 0;
    env.host.peer.set_pool(host_lines);
    env.host.peer.issue_percent = 20;
    env.host.peer.enabled = 1'b1;
    stage_watching = 1'b1;
    streaming = 1'b1;
    fork
      watch_stage();
    join_none
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        stream(port, streaming);
      join_none
    end

    // device fills of the streamed bank, four at a time so that their reads meet at the stage,
    // while the stream runs
    fill_port = env.ports - 1;
    env.wait_cycles(200);
    foreach (fill_lines[i]) begin
      sea_axi_item item;
      item = env.load_item({fill_lines[i], 6'd0}, 2);
      env.masters[fill_port].post(item);
      fills.push_back(item);
      if (i % 4 == 3) begin
        env.wait_cycles($urandom_range(60, 20));
      end
    end
    env.wait_cycles(stream_lines);
    streaming = 1'b0;
    foreach (fills[i]) begin
      fills[i].wait_done();
    end
    env.quiesce();
    stage_watching = 1'b0;
    env.wait_cycles(2);

    phase_fills = fills.size();
    phase_host_reads = device.host_reads - reads_before;
    phase_host_writes = device.host_writes - writes_before;
    figure("stage_wait_worst", real'(stage_wait_max), "cycles");
    figure("stage_wait_bound", real'(spec_stage_bound()), "cycles");
    figure("stage_lines_held", real'(stage_held), "lines");
    figure("stage_device_fills", real'(phase_fills), "lines");
    figure("stage_host_reads", real'(phase_host_reads), "requests");
    figure("stage_host_writes", real'(phase_host_writes), "requests");
    figure("stage_host_read_worst", real'(device.host_read_max), "cycles");
    figure("stage_host_read_bound", real'(device.host_read_bound), "cycles");
    figure("stage_host_write_worst", real'(device.host_write_max), "cycles");
    figure("stage_host_write_bound", real'(device.host_write_bound), "cycles");
    void'(sea_tb_report::check(
        device.late_host_requests == 0,
        "read_stage",
        $sformatf(
            "%0d host requests past their service bound", device.late_host_requests)
    ));
    void'(sea_tb_report::check(
        stage_late == 0,
        "read_stage",
        $sformatf(
            "%0d lines waited past T_stage at the read data stage", stage_late)
    ));
    void'(sea_tb_report::check(
        stage_held > 0 && phase_host_reads > 0,
        "read_stage",
        $sformatf(
            "thin phase: %0d lines held at the stage, %0d HostRd", stage_held, phase_host_reads)
    ));
  endtask
endclass

// the h random suite with device memory lines of both biases in the pool, without flips
class sea_test_rnd_dmix extends sea_test_rnd_bias;
  function new(sea_tb_env env);
    super.new(env);
    operations = 1200;
    budget = 600000;
    initial_bias = 8'b0000_0011;
  endfunction

  virtual task body();
    open_device_window();
    traffic = new(env);
    for (int unsigned page = 0; page < 4; page++) begin
      for (int unsigned i = 0; i < 4; i++) begin
        traffic.lines.push_back(device_line(page, i * 17 % 64));
      end
    end
    for (int unsigned i = 0; i < 8; i++) begin
      traffic.lines.push_back(env.contiguous_line(i));
      traffic.burst_lines.push_back(env.contiguous_line(i));
    end
    for (int unsigned i = 0; i < 4; i++) begin
      traffic.lines.push_back(env.conflict_line(i));
    end
    foreach (traffic.lines[i]) begin
      env.model.init_line(traffic.lines[i]);
      touch(traffic.lines[i]);
    end
    env.host.peer.set_pool(traffic.lines);
    traffic.run(operations * 4 / (env.ports > 4 ? env.ports : 4));
    finish();
    void'(sea_tb_report::check(
        device.host_reads > 10 && env.model.loads_checked > operations / 4 &&
                               env.model.atomics_checked > 0 && env.counts.snoops > 0,
        "rnd_dmix",
        $sformatf(
            "thin run: %0d HostRd, %0d loads, %0d atomics, %0d snoops",
            device.host_reads,
            env.model.loads_checked,
            env.model.atomics_checked,
            env.counts.snoops)
    ));
  endtask
endclass

// flip to host bias of a page with every line dirty and no misses in flight, alone and
// under a snoop flood, against T_flip of the interface specification
class sea_test_perf_flip_bound extends sea_test_dbuild_base;
  // victim entries of a bank (interface specification, Bounds)
  localparam int unsigned VICTIM_ENTRIES = 8;
  // other lines' writebacks can hold every victim entry of a bank but the spare one
  localparam int unsigned HELD_VICTIM_ENTRIES = VICTIM_ENTRIES - 1;
  int unsigned alone_flips = 3;
  int unsigned flood_flips = 3;
  int unsigned host_flips = 2;
  int unsigned evict_flips;
  int unsigned writeback_latency = 200;
  int unsigned flood_lines = 256;
  bit flood_one_bank = 1'b0;
  string test_name = "perf_flip_bound";
  logic [LINE_ADDR_W-1:0] flood[$];
  longint unsigned worst_alone;
  longint unsigned worst_flood;
  longint unsigned worst_host;
  longint unsigned worst_evict;
  longint unsigned writeback_worst;
  int unsigned evicts_held;
  int unsigned evicts_held_least;

  function new(sea_tb_env env);
    super.new(env);
    initial_bias = 8'b1111_1111;
    evict_flips = 2;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
    env.host.home.fixed_latency = 1'b0;
    env.host.home.delay_min = '{10, 1, 10, 1};
    env.host.home.delay_max = '{30, 1, 30, 1};
  endfunction

  static function int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // T_flip with L_r = L_w = LATENCY and an always-ready memory; held is L_held, the wait for
  // victim entries that other lines hold at the start
  function longint unsigned flip_bound(int unsigned held = LATENCY);
    return spec_flip_bound(LATENCY, LATENCY, held);
  endfunction

  // host memory lines that hold every victim entry once written back, eight a bank and
  // consecutive, so that one range command covers them
  function logic [LINE_ADDR_W-1:0] writeback_line(int unsigned index);
    return fresh_line(7000 + index / sea_tb_cfg::banks, index % sea_tb_cfg::banks);
  endfunction

  task dirty_writeback_lines();
    sea_axi_item items[$];
    sea_axi_item item;
    for (int unsigned i = 0; i < VICTIM_ENTRIES * sea_tb_cfg::banks; i++) begin
      env.model.init_line(writeback_line(i));
      item = env.store_item({writeback_line(i), 6'd0}, random_beat());
      env.masters[port_of(i)].post(item);
      items.push_back(item);
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end
  endtask

  // a range clean-invalidate takes a victim entry for each dirty line until its WbAck; the
  // replacement order is not specified, so conflict misses could not place the writebacks
  task start_writebacks();
    logic [LINE_ADDR_W-1:0] line;
    line = writeback_line(0);
    env.apb.write_ok(REG_MAINT_ADDR_LO, {line[25:0], 6'd0});
    env.apb.write_ok(REG_MAINT_ADDR_HI, 32'(line[LINE_ADDR_W-1:26]));
    env.apb.write_ok(REG_MAINT_LINES, 32'(VICTIM_ENTRIES * sea_tb_cfg::banks));
    env.apb.write_ok(REG_MAINT_CMD, {1'b1, 29'd0, 2'd3});
  endtask

  task wait_writebacks_done();
    logic [31:0] status;
    repeat (2000) begin
      env.apb.read_ok(REG_MAINT_STATUS, status);
      if (status[1]) begin
        void'(sea_tb_report::check(
            !status[2],
            test_name,
            $sformatf(
                "clean-invalidate ended with MAINT_STATUS 0x%0h", status)
        ));
        env.apb.write_ok(REG_MAINT_STATUS, 32'h6);
        return;
      end
      env.wait_cycles(8);
    end
    sea_tb_report::error(test_name, "clean-invalidate of the writeback lines did not finish");
  endtask

  // the home's writeback latency L_wb, DirtyEvict or WbClean on d2h REQ to WbAck on h2d RSP
  function longint unsigned writeback_time(longint since);
    longint unsigned longest;
    longest = 0;
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].cycle >= since && env.watch.requests[i].answered >= 0 &&
          env.watch.requests[i].op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN} &&
          env.watch.requests[i].answered - env.watch.requests[i].cycle > longest) begin
        longest = env.watch.requests[i].answered - env.watch.requests[i].cycle;
      end
    end
    return longest;
  endfunction

  // DirtyEvict and WbClean requests on d2h REQ from entry first of the link watch on that have
  // no WbAck yet, of one bank or of all
  function int unsigned writebacks_open(int unsigned first, int bank = -1);
    int unsigned count;
    for (int unsigned i = first; i < env.watch.requests.size(); i++) begin
      if (env.watch.requests[i].answered < 0 &&
          env.watch.requests[i].op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN} &&
          (bank < 0 || int'(env.watch.requests[i].tag.bank) == bank)) begin
        count++;
      end
    end
    return count;
  endfunction

  // fewest writebacks that any bank has open
  function int unsigned writebacks_open_least(int unsigned first);
    int unsigned least;
    least = VICTIM_ENTRIES;
    for (int bank = 0; bank < sea_tb_cfg::banks; bank++) begin
      if (writebacks_open(first, bank) < least) begin
        least = writebacks_open(first, bank);
      end
    end
    return least;
  endfunction

  // the flip ends when FLIP_STATUS shows DONE; the poll that saw it started at most one
  // read after the mark cleared, so its start cycle is taken as the end
  task timed_flip(int unsigned page, output longint unsigned cycles);
    longint started;
    longint poll;
    logic [31:0] status;
    bit slverr;
    flip(page, 1'b0, started);
    cycles = 0;
    repeat (20000) begin
      poll = longint'(sea_tb_report::cycle);
      env.apb.read(REG_FLIP_STATUS, status, slverr);
      if (status[1]) begin
        cycles = longint'(poll - started);
        void'(sea_tb_report::check(!status[2], test_name, "flip command refused"));
        env.apb.write(REG_FLIP_STATUS, 32'h6, slverr);
        break;
      end
    end
    void'(sea_tb_report::check(
        cycles != 0, test_name, $sformatf("flip of page %0d did not finish", page)
    ));
    void'(sea_tb_report::check(
        !table_bit(page), test_name, $sformatf("table still shows page %0d in device bias", page)
    ));
  endtask

  // a load of the second agent triggers the flip; it runs from the cycle the home sends the
  // HostRd, one before it arrives, until STATUS.FLIP_BUSY reads clear
  task host_timed_flip(int unsigned page, output longint unsigned cycles);
    longint started;
    longint poll;
    logic [31:0] status;
    bit seen;
    bit sent;
    env.host.peer.start(device_line(page, 0), PEER_LOAD);
    repeat (1000) begin
      foreach (device.requests[tag]) begin
        if (device.requests[tag].sent && device.requests[tag].line == device_line(page, 0)) begin
          started = longint'(device.requests[tag].issued);
          sent = 1'b1;
        end
      end
      if (sent) begin
        break;
      end
      env.wait_cycles(1);
    end
    void'(sea_tb_report::check(sent, test_name, "the home sent no HostRd for the second agent"));
    cycles = 0;
    repeat (20000) begin
      poll = longint'(sea_tb_report::cycle);
      env.apb.read_ok(REG_STATUS, status);
      if (status[3]) begin
        seen = 1'b1;
      end else if (seen) begin
        cycles = longint'(poll - started);
        break;
      end
    end
    void'(sea_tb_report::check(
        cycles != 0,
        test_name,
        $sformatf(
            "host-triggered flip of page %0d not seen to finish", page)
    ));
    while (env.host.peer.outstanding() != 0) begin
      env.wait_cycles(1);
    end
    void'(sea_tb_report::check(
        !table_bit(
            page
        ),
        test_name,
        $sformatf(
            "table still shows page %0d in device bias after a host access", page)
    ));
  endtask

  // every line of the page dirty in the cache, then nothing in flight
  task dirty_page(int unsigned page);
    sea_axi_item items[$];
    sea_axi_item item;
    for (int unsigned i = 0; i < 64; i++) begin
      item = env.store_item({device_line(page, i), 6'd0}, random_beat());
      env.masters[port_of(i)].post(item);
      items.push_back(item);
      touch(device_line(page, i));
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end
    env.wait_cycles(50);
  endtask

  // host memory lines held by the device, taken by the peer all at once as the flip starts
  task prepare_flood();
    sea_axi_item items[$];
    sea_axi_item item;
    flood.delete();
    for (int unsigned i = 0; i < flood_lines; i++) begin
      if (flood_one_bank) begin
        flood.push_back(fresh_line(i, 0));
      end else begin
        flood.push_back(fresh_line(i / sea_tb_cfg::banks, i % sea_tb_cfg::banks));
      end
      env.model.init_line(flood[i]);
      item = env.load_item({flood[i], 6'd0}, 2);
      env.masters[port_of(i)].post(item);
      items.push_back(item);
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end
  endtask

  task start_flood();
    foreach (flood[i]) begin
      env.host.peer.start(flood[i], PEER_STORE);
    end
  endtask

  virtual task body();
    longint unsigned cycles;
    int unsigned snoops_before;
    int unsigned snoops_during;
    open_device_window();
    devmem.read_latency  = LATENCY;
    devmem.write_latency = LATENCY;
    for (int unsigned round = 0; round < alone_flips; round++) begin
      dirty_page(round);
      timed_flip(round, cycles);
      worst_alone = cycles > worst_alone ? cycles : worst_alone;
    end
    for (int unsigned round = 0; round < flood_flips; round++) begin
      prepare_flood();
      dirty_page(alone_flips + round);
      snoops_before = env.watch.snoops.size();
      start_flood();
      timed_flip(alone_flips + round, cycles);
      snoops_during += env.watch.snoops.size() - snoops_before;
      worst_flood = cycles > worst_flood ? cycles : worst_flood;
      while (env.host.peer.outstanding() != 0) begin
        env.wait_cycles(1);
      end
    end
    for (int unsigned round = 0; round < host_flips; round++) begin
      dirty_page(alone_flips + flood_flips + round);
      host_timed_flip(alone_flips + flood_flips + round, cycles);
      worst_host = cycles > worst_host ? cycles : worst_host;
    end

    // the home holds WbAck back while writebacks hold every victim entry but the spare one in
    // every bank, and the flip starts while they wait
    for (int unsigned round = 0; round < evict_flips; round++) begin
      int unsigned page;
      int unsigned held_before;
      int unsigned first;
      int unsigned held;
      int unsigned least;
      longint since;
      page = (alone_flips + flood_flips + host_flips + round) % DEV_PAGES;
      if (!table_bit(page)) begin
        longint started;
        flip(page, 1'b1, started);
        wait_flip();
      end
      dirty_page(page);
      dirty_writeback_lines();
      held_before = env.host.home.writeback_delay;
      env.host.home.writeback_delay = writeback_latency;
      since = longint'(sea_tb_report::cycle);
      first = env.watch.requests.size();
      start_writebacks();

      // a held writeback stays open for writeback_latency cycles, so none is missed here
      repeat (writeback_latency) begin
        if (writebacks_open_least(first) >= HELD_VICTIM_ENTRIES) begin
          break;
        end
        env.wait_cycles(1);
      end
      held  = writebacks_open(first);
      least = writebacks_open_least(first);
      evicts_held = held > evicts_held ? held : evicts_held;
      if (round == 0 || least < evicts_held_least) begin
        evicts_held_least = least;
      end
      timed_flip(page, cycles);
      worst_evict = cycles > worst_evict ? cycles : worst_evict;
      wait_writebacks_done();
      env.host.home.writeback_delay = held_before;
      writeback_worst = writeback_time(since) > writeback_worst ? writeback_time(since) :
          writeback_worst;
    end
    if (evict_flips != 0) begin
      longint unsigned bound;
      bound = flip_bound(writeback_worst > LATENCY ? int'(writeback_worst) : LATENCY);
      figure({test_name, "_writebacks_worst"}, real'(worst_evict), "cycles");
      figure({test_name, "_writebacks_held"}, real'(evicts_held), "writebacks");
      figure({test_name, "_writebacks_held_least_bank"}, real'(evicts_held_least), "writebacks");
      figure({test_name, "_writeback_latency"}, real'(writeback_worst), "cycles");
      figure({test_name, "_writebacks_bound"}, real'(bound), "cycles");
      void'(sea_tb_report::check(
          evicts_held_least >= HELD_VICTIM_ENTRIES && writeback_worst >= writeback_latency,
          test_name,
          $sformatf(
              "%0d writebacks open at the flip's start, %0d in one bank, writeback latency %0d",
              evicts_held,
              evicts_held_least,
              writeback_worst)
      ));
      void'(sea_tb_report::check(
          worst_evict <= bound,
          test_name,
          $sformatf(
              "flip with %0d writebacks outstanding took %0d cycles, T_flip with L_wb %0d is %0d",
              evicts_held,
              worst_evict,
              writeback_worst,
              bound)
      ));
    end
    if (alone_flips != 0) begin
      figure({test_name, "_alone_worst"}, real'(worst_alone), "cycles");
    end
    if (host_flips != 0) begin
      figure({test_name, "_host_triggered_worst"}, real'(worst_host), "cycles");
    end
    if (flood_flips != 0) begin
      figure({test_name, "_flood_worst"}, real'(worst_flood), "cycles");
      figure({test_name, "_flood_snoops"}, real'(snoops_during), "snoops");
      void'(sea_tb_report::check(
          snoops_during >= flood_flips * 8,
          test_name,
          $sformatf(
              "only %0d snoops arrived during the flooded flips", snoops_during)
      ));
    end
    figure({test_name, "_bound"}, real'(flip_bound()), "cycles");
    void'(sea_tb_report::check(
        worst_alone <= flip_bound() && worst_flood <= flip_bound() && worst_host <= flip_bound(),
        test_name,
        $sformatf(
            "flip took %0d cycles alone, %0d under the flood and %0d on a host access, T_flip is %0d",
            worst_alone,
            worst_flood,
            worst_host,
            flip_bound())
    ));
    finish();
  endtask
endclass

// design review DR-03: a snoop right behind a host-bias grant of E, which must carry data
class sea_test_dr03 extends sea_test_dbuild_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.host.home.snoop_race_percent = 100;
    env.host.home.grant_e_percent = 100;
    env.host.peer.issue_percent = 0;
  endfunction

  virtual task body();
    sea_axi_item item;
    int unsigned grants_before;
    int unsigned snoops_before;
    open_device_window();
    grants_before = device.read_grants;
    snoops_before = env.host.home.race_snoops;
    for (int unsigned i = 0; i < 24; i++) begin
      load_line(port_of(i), device_line(1, i), item);
      void'(sea_tb_report::check(
          item.rresp[0] == RESP_OKAY,
          "dr03",
          $sformatf(
              "load %0d of a host-bias line did not get OKAY", i)
      ));
    end
    env.host.home.snoop_race_percent = 0;
    void'(sea_tb_report::check(
        device.read_grants - grants_before >= 24 && env.host.home.race_snoops - snoops_before >= 24,
        "dr03",
        $sformatf(
            "%0d grants after HostRd, %0d snoops behind grants",
            device.read_grants - grants_before,
            env.host.home.race_snoops - snoops_before)
    ));
    finish();
  endtask
endclass

// design review DR-04: flip to device bias with the recall writes delayed; the engine's
// stores after the flip must not be overwritten by a late HostWr
class sea_test_dr04 extends sea_test_dbuild_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
  endfunction

  virtual task body();
    sea_axi_item item;
    longint started;
    logic [LINE_ADDR_W-1:0] lines[$];
    open_device_window();
    for (int unsigned i = 0; i < 8; i++) begin
      lines.push_back(device_line(2, i));
    end
    env.host.peer.set_pool(lines);
    for (int unsigned i = 0; i < 8; i++) begin
      env.host.peer.start(device_line(2, i), PEER_STORE);
      touch(device_line(2, i));
    end
    while (env.host.peer.outstanding() != 0) begin
      env.wait_cycles(1);
    end

    // recall writes answered late, out of order
    devmem.write_latency = 400;
    devmem.extra_percent = 50;
    devmem.extra_max = 300;
    flip(2, 1'b1, started);
    wait_flip();
    devmem.write_latency = LATENCY;
    devmem.extra_percent = 0;
    void'(sea_tb_report::check(
        device.bias_grants == 1 && table_bit(2), "dr04", "no BiasGrant or table bit after the flip"
    ));

    // the engines read the recalled values and store new ones at once
    for (int unsigned i = 0; i < 8; i++) begin
      load_line(port_of(i), device_line(2, i), item);
      store_line(port_of(i), device_line(2, i), random_line(), item);
    end
    env.wait_cycles(1000);
    finish();
  endtask
endclass

// design review DR-06: a software flip to device bias waits for BiasGrant with recall writes
// pending while host requests to other device-bias pages need the host flip context
class sea_test_dr06 extends sea_test_dbuild_base;
  function new(sea_tb_env env);
    super.new(env);
    initial_bias = 8'b1111_0000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
  endfunction

  virtual task body();
    sea_axi_item item;
    longint started;
    int unsigned operations;
    open_device_window();

    // the peer holds lines of page 3 modified, so the flip recalls them with HostWr
    for (int unsigned i = 0; i < 8; i++) begin
      env.host.peer.start(device_line(3, i * 5), PEER_STORE);
      touch(device_line(3, i * 5));
    end
    while (env.host.peer.outstanding() != 0) begin
      env.wait_cycles(1);
    end
    devmem.write_latency = 200;
    flip(3, 1'b1, started);

    // random host accesses to the device-bias pages 4 to 7 meanwhile
    operations = 0;
    repeat (60) begin
      logic [LINE_ADDR_W-1:0] line;
      line = device_line($urandom_range(7, 4), $urandom_range(15));
      touch(line);
      if (env.host.peer.waiting.exists(line)) begin
        continue;
      end
      env.host.peer.start(line, $urandom_range(1) ? PEER_STORE : PEER_LOAD);
      operations++;
      env.wait_cycles($urandom_range(20));
    end
    repeat (20000) begin
      if (env.host.peer.outstanding() == 0) begin
        break;
      end
      env.wait_cycles(1);
    end
    void'(sea_tb_report::check(
        env.host.peer.outstanding() == 0,
        "dr06",
        $sformatf(
            "%0d of %0d host accesses still waiting", env.host.peer.outstanding(), operations)
    ));
    wait_flip();
    devmem.write_latency = LATENCY;
    void'(sea_tb_report::check(
        table_bit(3) && device.bias_grants == 1, "dr06", "page 3 did not flip to device bias"
    ));
    for (int unsigned i = 0; i < 8; i++) begin
      load_line(port_of(i), device_line(3, i * 5), item);
    end
    finish();
  endtask
endclass

// design review DR-12: a flood of snoops into one bank during a flip, which must still end
// within T_flip
class sea_test_dr12 extends sea_test_perf_flip_bound;
  function new(sea_tb_env env);
    super.new(env);
    alone_flips = 0;
    host_flips = 0;
    flood_flips = 2;
    flood_lines = 192;
    flood_one_bank = 1'b1;
    evict_flips = 0;
    test_name = "dr12";
  endfunction
endclass
