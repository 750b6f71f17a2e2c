// cycle of the last bias table write the master issued
class sea_closure_table_writes extends sea_devmem_observer;
  sea_home_device device;
  longint issued;

  function new(sea_home_device device);
    this.device = device;
  endfunction

  virtual function void devmem_event(devmem_event_t item);
    if (item.kind == DEVMEM_WRITE_ISSUED && device.table_line(longint'(item.line) << 6)) begin
      issued = longint'(item.cycle);
    end
  endfunction
endclass

// flips whose flush, parked host requests and held misses could wait on each other
virtual class sea_test_closure_base extends sea_test_holes_base;
  function new(sea_tb_env env, string test_name);
    super.new(env, test_name);
  endfunction

  // the software flip and an access both end within the cycles given, or the test stops
  task wait_both(sea_axi_item item, int unsigned cycles, output bit ended,
                 output logic [31:0] status);
    bit slverr;
    bit flip_done;
    flip_done = 1'b0;
    ended = 1'b0;
    status = '0;
    for (int unsigned waited = 0; waited < cycles; waited += 8) begin
      if (!flip_done) begin
        env.apb.read(REG_FLIP_STATUS, status, slverr);
        if (status[1]) begin
          flip_done = 1'b1;
          env.apb.write(REG_FLIP_STATUS, 32'h6, slverr);
        end
      end
      if (flip_done && (item == null || item.done)) begin
        ended = 1'b1;
        return;
      end
      env.wait_cycles(8);
    end
    sea_tb_report::error(test_name, $sformatf(
                         "after %0d cycles: software flip %s, access %s", cycles,
                         flip_done ? "done" : "busy",
                         item == null || item.done ? "done" : "outstanding"));
  endtask

  task wait_both_store(sea_axi_item item, int unsigned cycles = 4000);
    repeat (cycles) begin
      if (item.done) begin
        return;
      end
      env.wait_cycles(1);
    end
    sea_tb_report::error(test_name, $sformatf("store outstanding after %0d cycles", cycles));
  endtask
endclass

// A load of a device-bias page whose table read fails goes to the home, and a software flip
// of the page to device bias starts before the home's HostRd for the grant is looked up. The
// flip's flush must not wait for that miss while the HostRd is parked until the flush ends.
class sea_test_dir_flip_failed_home extends sea_test_closure_base;
  localparam int unsigned PAGE = 2;

  function new(sea_tb_env env);
    super.new(env, "dir_flip_failed_home");
    initial_bias = 8'b0000_0100;
  endfunction

  virtual task body();
    sea_axi_item load;
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    logic [31:0] status;
    int unsigned grants_before;
    bit ended;
    bit slverr;
    open_device_window();
    line = device_line(PAGE, 13);

    // each table read takes 150 cycles; the load's read and the HostRd's read fail
    devmem.read_latency = 150;
    device.table_error_pages[DEV_BASE+PAGE] = 1'b1;
    fail_table_reads(2);
    env.apb.write(REG_FLIP_PAGE_LO, 32'(DEV_BASE + PAGE), slverr);
    env.apb.write(REG_FLIP_PAGE_HI, 32'((DEV_BASE + PAGE) >> 32), slverr);
    grants_before = device.read_grants;
    load = env.load_item({line, 6'd0}, 2);
    env.masters[0].post(load);
    touch(line);

    // the flip starts once the home holds the miss for its HostRd
    repeat (4000) begin
      if (device.read_grants != grants_before) begin
        break;
      end
      env.wait_cycles(1);
    end
    void'(sea_tb_report::check(
        device.read_grants != grants_before, test_name, "the load did not reach the home"
    ));
    env.apb.write(REG_FLIP_CMD, 32'h8000_0001, slverr);

    wait_both(load, 8000, ended, status);
    if (!ended) begin
      return;
    end
    devmem.clear_injections();
    device.table_error_pages.delete(DEV_BASE + PAGE);
    devmem.read_latency = LATENCY;
    void'(sea_tb_report::check(
        load.rresp[0] == RESP_OKAY && !status[2] && table_bit(PAGE),
        test_name,
        $sformatf(
            "load RRESP %0d, FLIP_STATUS 0x%0h, table bit %0d", load.rresp[0], status, table_bit(
            PAGE))
    ));

    // the page serves both sides afterwards
    load_line(0, device_line(PAGE, 14), item);
    peer_op(device_line(PAGE, 15), PEER_STORE);
    load_line(0, line, item);
    finish();
  endtask
endclass

// A HostRd to a device-bias page waits for the host context, busy with another page's flip
// under slow device memory writes. A software flip of the HostRd's page to device bias, the
// bias the page has, is issued around the cycle that the other flip ends and lets the HostRd
// look its page up. The HostRd must flip the page to host bias, writing the engines' dirty
// copy, before it is answered.
class sea_test_dir_flip_waiter_same_bias extends sea_test_closure_base;
  localparam int unsigned BUSY_PAGE = 1;
  localparam int unsigned PAGE = 3;
  localparam int unsigned BUSY_LINES = 8;
  localparam int unsigned WRITE_LATENCY = 200;
  localparam int FIRST_OFFSET = -10;
  localparam int ROUNDS = 20;
  sea_closure_table_writes table_writes;

  function new(sea_tb_env env);
    super.new(env, "dir_flip_waiter_same_bias");
    budget = 400000;
    initial_bias = 8'b0000_1010;
    table_writes = new(device);
    devmem.observers.push_back(table_writes);
  endfunction

  virtual function void configure();
    super.configure();
    env.host.peer.evict_percent = 0;
    env.host.home.snoop_race_percent = 0;
  endfunction

  task back_to_device(int unsigned page);
    longint started;
    if (!table_bit(page)) begin
      flip(page, 1'b1, started);
      wait_flip();
    end
  endtask

  virtual task body();
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    logic [31:0] status;
    longint issued_before;
    bit ended;
    bit slverr;
    open_device_window();
    devmem.write_latency = WRITE_LATENCY;
    for (int round = 0; round < ROUNDS; round++) begin
      back_to_device(BUSY_PAGE);
      back_to_device(PAGE);
      line = device_line(PAGE, 20 + round % 16);

      // dirty lines of both pages
      for (int unsigned i = 0; i < BUSY_LINES; i++) begin
        store_line(port_of(i), device_line(BUSY_PAGE, i), random_line(), item);
      end
      store_line(0, line, random_line(), item);

      // the second agent's access to the busy page takes the host context, then its load of the
      // line waits for it
      issued_before = table_writes.issued;
      env.host.peer.start(device_line(BUSY_PAGE, 40), PEER_LOAD);
      touch(device_line(BUSY_PAGE, 40));
      env.wait_cycles(20);
      env.host.peer.start(line, PEER_LOAD);

      // the software flip lands around the end of the busy page's table write
      env.apb.write(REG_FLIP_PAGE_LO, 32'(DEV_BASE + PAGE), slverr);
      env.apb.write(REG_FLIP_PAGE_HI, 32'((DEV_BASE + PAGE) >> 32), slverr);
      repeat (4000) begin
        if (table_writes.issued != issued_before) begin
          break;
        end
        env.wait_cycles(1);
      end
      void'(sea_tb_report::check(
          table_writes.issued != issued_before,
          test_name,
          $sformatf(
              "round %0d: the busy page's flip wrote no table", round)
      ));
      env.wait_cycles(WRITE_LATENCY + FIRST_OFFSET + round);
      env.apb.write(REG_FLIP_CMD, 32'h8000_0001, slverr);
      wait_both(null, 4000, ended, status);
      if (!ended) begin
        return;
      end
      peer_wait();
      void'(sea_tb_report::check(
          !status[2] && !table_bit(BUSY_PAGE),
          test_name,
          $sformatf(
              "round %0d: FLIP_STATUS 0x%0h, busy page's table bit %0d",
              round,
              status,
              table_bit(
                  BUSY_PAGE
              ))
      ));
    end
    devmem.write_latency = LATENCY;
    finish();
  endtask
endclass

// A flip to host bias of a failed page, shared by both sides, while an engine store upgrades
// one of its lines. The store is accepted after the flip's GO, so an Upgrade is held by the
// mark with its shared copy in the fill buffer, and the rounds move it across the flush's
// operation on that line. Each flip and store must end, and at least one round must hold its
// Upgrade until the flip ends.
class sea_test_dir_flip_held_upgrade_sweep extends sea_test_closure_base;
  localparam int unsigned PAGE = 5;
  localparam int unsigned FIRST_DELAY = 4;
  localparam int unsigned STEP = 3;
  localparam int ROUNDS = 20;

  function new(sea_tb_env env);
    super.new(env, "dir_flip_held_upgrade_sweep");
    budget = 400000;
    initial_bias = 8'b0010_0000;
  endfunction

  virtual task body();
    sea_axi_item item;
    sea_axi_item store;
    logic [LINE_ADDR_W-1:0] line;
    logic [31:0] status;
    longint started;
    longint flip_done;
    longint upgrade_cycle;
    int unsigned held;
    bit ended;
    bit slverr;
    open_device_window();
    held = 0;
    line = device_line(PAGE, 0);
    for (int round = 0; round < ROUNDS; round++) begin
      // a HostRd fails the page's table read and its flip leaves the page failed and flushed,
      // then both sides share the line
      device.table_error_pages[DEV_BASE+PAGE] = 1'b1;
      fail_table_reads(0);
      peer_op(device_line(PAGE, 32 + round), PEER_LOAD);
      peer_op(line, PEER_LOAD);
      load_line(0, line, item);
      devmem.clear_injections();
      clear_error_log();

      // the store reaches the bank a swept number of cycles after the flip's GO
      store = env.store_item({line, 6'd0}, random_beat());
      env.apb.write(REG_FLIP_PAGE_LO, 32'(DEV_BASE + PAGE), slverr);
      env.apb.write(REG_FLIP_PAGE_HI, 32'((DEV_BASE + PAGE) >> 32), slverr);
      env.apb.write(REG_FLIP_CMD, 32'h8000_0000, slverr);
      started = longint'(sea_tb_report::cycle);
      env.wait_cycles(FIRST_DELAY + STEP * round);
      env.masters[0].post(store);
      wait_both(null, 8000, ended, status);
      if (!ended) begin
        return;
      end
      flip_done = longint'(sea_tb_report::cycle);
      wait_both_store(store);
      if (!store.done) begin
        return;
      end
      device.table_error_pages.delete(DEV_BASE + PAGE);

      // an upgrade held by the mark leaves only after the flip
      upgrade_cycle = 0;
      foreach (env.watch.requests[i]) begin
        if (env.watch.requests[i].line == line && env.watch.requests[i].op == DREQ_UPGRADE &&
            env.watch.requests[i].cycle >= started) begin
          upgrade_cycle = env.watch.requests[i].cycle;
        end
      end
      if (upgrade_cycle != 0 && upgrade_cycle + 32 >= flip_done) begin
        held++;
      end
      void'(sea_tb_report::check(
          store.bresp == RESP_OKAY && !status[2] && !table_bit(PAGE),
          test_name,
          $sformatf(
              "round %0d: BRESP %0d, FLIP_STATUS 0x%0h, table bit %0d",
              round,
              store.bresp,
              status,
              table_bit(
                  PAGE
              ))
      ));
      peer_op(line, PEER_LOAD);
    end
    void'(sea_tb_report::check(
        held != 0, test_name, "no round held its upgrade under the flip's mark"
    ));
    sea_tb_report::info(test_name, $sformatf("%0d of %0d upgrades held by the mark", held, ROUNDS));
    finish();
  endtask
endclass
