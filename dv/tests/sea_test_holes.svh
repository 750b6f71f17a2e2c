// device memory reads of one page that no HostRd explains
class sea_holes_direct_reads extends sea_devmem_observer;
  sea_home_device device;
  line_t page;
  bit watching;
  int unsigned reads;

  function new(sea_home_device device, line_t page);
    this.device = device;
    this.page   = page;
  endfunction

  virtual function void devmem_event(devmem_event_t item);
    longint unsigned offset;
    line_t line;
    offset = longint'(item.line) << 6;
    if (!watching || item.kind != DEVMEM_READ_ISSUED || device.table_line(offset)) begin
      return;
    end
    line = device.line_of_offset(offset);
    if (device.page_of(line) != page) begin
      return;
    end
    foreach (device.requests[tag]) begin
      if (device.requests[tag].sent && device.requests[tag].op == HREQ_RD &&
          device.requests[tag].line == line) begin
        return;
      end
    end
    reads++;
    sea_tb_report::error("holes", $sformatf(
                         "device read line 0x%0h of a page served in host bias, with no HostRd", line
                         ));
  endfunction
endclass

// tests of the D build's error and hang paths
virtual class sea_test_holes_base extends sea_test_dbuild_base;
  string test_name;

  function new(sea_tb_env env, string test_name);
    super.new(env);
    this.test_name = test_name;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
  endfunction

  function devmem_line_t table_line();
    return devmem_line_t'(TABLE_OFFSET >> 6);
  endfunction

  // the next table read fails; rewriting the window base empties the bias cache
  task fail_table_reads(int unsigned count);
    devmem.inject_error(table_line(), RESP_SLVERR, 1'b1, 1'b0, count);
    env.apb.write_ok(REG_DEV_BASE_LO, 32'(DEV_BASE));
  endtask

  task peer_wait();
    repeat (20000) begin
      if (env.host.peer.outstanding() == 0) begin
        return;
      end
      env.wait_cycles(1);
    end
    sea_tb_report::error(test_name, "peer operation did not finish");
  endtask

  task peer_op(logic [LINE_ADDR_W-1:0] line, peer_op_e kind);
    env.host.peer.start(line, kind);
    touch(line);
    peer_wait();
  endtask

  task expect_logged(err_type_e kind, string what);
    logic [31:0] status;
    logic [31:0] type_value;
    env.apb.read_ok(REG_ERR_STATUS, status);
    env.apb.read_ok(REG_ERR_TYPE, type_value);
    void'(sea_tb_report::check(
        status[0] && status[2] && type_value[3:0] == kind,
        test_name,
        $sformatf(
            "%s: ERR_STATUS 0x%0h, ERR_TYPE %0d, expected %0d", what, status, type_value[3:0], kind)
    ));
  endtask

  // FLIP_STATUS after the software flip ends, cleared after
  task flip_status(output logic [31:0] status, input int unsigned timeout_cycles = 20000);
    bit slverr;
    repeat (timeout_cycles / 8) begin
      env.apb.read(REG_FLIP_STATUS, status, slverr);
      if (status[1]) begin
        env.apb.write(REG_FLIP_STATUS, 32'h6, slverr);
        return;
      end
      env.wait_cycles(8);
    end
    sea_tb_report::error(test_name, "software flip did not finish");
  endtask
endclass

// Table reads that fail on a device-bias page. A HostRd served while the table cannot be read
// must not leave the device free to read the page's lines directly once the table reads well.
class sea_test_dir_bias_error_page extends sea_test_holes_base;
  sea_holes_direct_reads direct;

  function new(sea_tb_env env);
    super.new(env, "dir_bias_error_page");
    initial_bias = 8'b0000_0001;
    direct = new(device, DEV_BASE);
    devmem.observers.push_back(direct);
  endfunction

  virtual task body();
    sea_axi_item item;
    int unsigned grants_before;
    longint started;
    open_device_window();

    // the peer stores to a line while one table read fails, then an engine loads it
    fail_table_reads(1);
    direct.watching = 1'b1;
    peer_op(device_line(0, 5), PEER_STORE);
    load_line(0, device_line(0, 5), item);
    void'(sea_tb_report::check(
        item.rresp[0] == RESP_OKAY, test_name, "load after the peer's store did not get OKAY"
    ));
    expect_logged(ERR_BIAS_TABLE, "table read error on a HostRd");
    clear_error_log();
    direct.watching = 1'b0;

    // back to device bias, then two failed reads: the engine's miss and the home's HostRd
    flip(0, 1'b1, started);
    wait_flip();
    void'(sea_tb_report::check(table_bit(0), test_name, "page 0 did not return to device bias"));
    device.table_error_pages[DEV_BASE] = 1'b1;
    fail_table_reads(2);
    direct.watching = 1'b1;
    grants_before = device.read_grants;
    load_line(0, device_line(0, 1), item);
    void'(sea_tb_report::check(
        item.rresp[0] == RESP_OKAY && device.read_grants == grants_before + 1,
        test_name,
        $sformatf(
            "load with two failed table reads: %0d grants after HostRd", device.read_grants -
            grants_before)
    ));

    // the table reads well now; the page's other lines follow the first
    grants_before = device.read_grants;
    for (int unsigned i = 2; i < 6; i++) begin
      load_line(port_of(i), device_line(0, i), item);
    end
    void'(sea_tb_report::check(
        device.read_grants == grants_before + 4,
        test_name,
        $sformatf(
            "%0d of 4 loads after the failed reads went through the home", device.read_grants -
            grants_before)
    ));
    expect_logged(ERR_BIAS_TABLE, "two table read errors");
    peer_op(device_line(0, 9), PEER_STORE);
    peer_op(device_line(0, 2), PEER_LOAD);
    load_line(0, device_line(0, 9), item);
    direct.watching = 1'b0;
    device.table_error_pages.delete(DEV_BASE);
    void'(sea_tb_report::check(
        direct.reads == 0, test_name, $sformatf("%0d direct reads", direct.reads)
    ));
    finish();
  endtask
endclass

// A flip to device bias whose table update fails after BiasGrant: the flip ends with ERROR,
// BiasGrantAck closes the home's acquisition, and the page stays in host bias until a later
// flip writes the table.
class sea_test_dir_flip_table_error extends sea_test_holes_base;
  function new(sea_tb_env env);
    super.new(env, "dir_flip_table_error");
  endfunction

  virtual task body();
    sea_axi_item item;
    logic [31:0] status;
    longint started;
    int unsigned grants_before;
    int unsigned acks_before;
    open_device_window();

    // engines and the peer hold lines of page 3 under host bias
    for (int unsigned i = 0; i < 4; i++) begin
      load_line(port_of(i), device_line(3, i), item);
    end
    for (int unsigned i = 4; i < 8; i++) begin
      peer_op(device_line(3, i), PEER_STORE);
    end

    // BiasGrant comes late; the bias cache is emptied meanwhile and the update's read fails
    device.bias_grant_delay = 1000;
    acks_before = device.bias_grants;
    flip(3, 1'b1, started);
    env.wait_cycles(400);
    device.table_error_pages[DEV_BASE+3] = 1'b1;
    fail_table_reads(1);
    flip_status(status);
    device.bias_grant_delay = 0;
    void'(sea_tb_report::check(
        status[2] && !table_bit(3) && device.bias_grants == acks_before + 1,
        test_name,
        $sformatf(
            "flip with a failed update: FLIP_STATUS 0x%0h, table bit %0d", status, table_bit(3))
    ));
    env.wait_cycles(100);
    void'(sea_tb_report::check(
        device.acquire_state.size() == 0, test_name, "BiasGrantAck not sent after the failed update"
    ));
    expect_logged(ERR_BIAS_TABLE, "failed table update");
    clear_error_log();

    // host bias still: engine misses go through the home, the peer reads through HostRd
    grants_before = device.read_grants;
    for (int unsigned i = 0; i < 8; i++) begin
      load_line(port_of(i), device_line(3, i), item);
    end
    void'(sea_tb_report::check(
        device.read_grants >= grants_before + 4,
        test_name,
        $sformatf(
            "%0d grants after HostRd for 8 loads after the failed flip", device.read_grants -
            grants_before)
    ));
    peer_op(device_line(3, 9), PEER_STORE);
    device.table_error_pages.delete(DEV_BASE + 3);

    // a second flip writes the table
    flip(3, 1'b1, started);
    wait_flip();
    void'(sea_tb_report::check(table_bit(3), test_name, "second flip left page 3 in host bias"));
    for (int unsigned i = 0; i < 10; i++) begin
      load_line(port_of(i), device_line(3, i), item);
    end
    finish();
  endtask
endclass

// host write data with no HostWr is a protocol error and changes nothing
class sea_test_dir_host_data_stray extends sea_test_holes_base;
  function new(sea_tb_env env);
    super.new(env, "dir_host_data_stray");
  endfunction

  task stray_beat(int unsigned tag, bit beat);
    home_data_item_t item;
    item.ready = env.host.home.cycle;
    item.target = 0;
    item.message.kind = HDATA_HOST_WR;
    item.message.tag = LINK_TAG_W'(tag);
    item.message.beat = beat;
    item.message.poison = 1'b0;
    item.message.mask = '1;
    item.message.data = random_beat();
    env.host.home.data_queue.push_back(item);
  endtask

  virtual task body();
    logic [31:0] ce_before;
    logic [31:0] ue_before;
    logic [31:0] ce_after;
    logic [31:0] ue_after;
    logic [LINE_ADDR_W-1:0] line;
    open_device_window();
    clear_error_log();
    error_counts(ce_before, ue_before);

    // two beats of tag 0, which the home's next HostWr takes
    stray_beat(0, 1'b1);
    stray_beat(0, 1'b0);
    env.wait_cycles(100);
    expect_logged(ERR_PROTOCOL, "host write data without HostWr");
    error_counts(ce_after, ue_after);
    void'(sea_tb_report::check(
        ue_after == ue_before + 2 && ce_after == ce_before,
        test_name,
        $sformatf(
            "%0d uncorrectable events for two stray beats", ue_after - ue_before)
    ));
    clear_error_log();

    // the peer's writebacks still write their own data
    for (int unsigned i = 0; i < 4; i++) begin
      line = device_line(2, i);
      peer_op(line, PEER_STORE);
      env.host.peer.recall(line, 1'b1);
      peer_wait();
    end
    env.wait_cycles(500);
    error_counts(ce_after, ue_after);
    void'(sea_tb_report::check(
        ue_after == ue_before + 2, test_name, "errors logged for the HostWr that followed"
    ));
    finish();
  endtask
endclass

// A flip to host bias of a failed page while an engine store upgrades a shared copy of the
// page: the upgrade allocates under the mark, and the flush passes it instead of waiting for
// the flip that holds it.
class sea_test_dir_flip_held_upgrade extends sea_test_holes_base;
  function new(sea_tb_env env);
    super.new(env, "dir_flip_held_upgrade");
    initial_bias = 8'b0010_0000;
  endfunction

  virtual task body();
    sea_axi_item item;
    sea_axi_item store;
    longint started;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned reads_before;
    int unsigned m_before;
    open_device_window();
    line = device_line(5, 40);

    // the table cannot be read: the page is failed, then flushed, and shared by both sides
    device.table_error_pages[DEV_BASE+5] = 1'b1;
    fail_table_reads(0);
    peer_op(line, PEER_LOAD);
    load_line(0, line, item);
    for (int unsigned i = 0; i < 4; i++) begin
      load_line(port_of(i), device_line(5, i), item);
    end
    devmem.clear_injections();
    clear_error_log();

    // the store is accepted as the flip starts and upgrades under its mark
    reads_before = device.read_grants;
    m_before = env.host.home.grants[2];
    store = env.store_item({line, 6'd0}, random_beat());
    flip(5, 1'b0, started);
    env.masters[0].post(store);
    wait_flip();
    store.wait_done();
    device.table_error_pages.delete(DEV_BASE + 5);
    void'(sea_tb_report::check(
        store.bresp == RESP_OKAY && !table_bit(5),
        test_name,
        $sformatf(
            "store during the flip: BRESP %0d, table bit %0d", store.bresp, table_bit(5))
    ));
    void'(sea_tb_report::check(
        device.read_grants == reads_before && env.host.home.grants[2] == m_before + 1,
        test_name,
        $sformatf(
            "store not an upgrade: %0d HostRd grants, %0d GrantM",
            device.read_grants - reads_before,
            env.host.home.grants[2] - m_before)
    ));
    peer_op(line, PEER_LOAD);
    finish();
  endtask
endclass

// Reset while the device memory master has reads and writes outstanding and a flip runs, with
// an access on every port presented for the first cycle after the reset. The cache loses its
// lines without writeback, so each device memory line starts again from device memory.
class sea_test_dir_reset_devmem extends sea_test_holes_base;
  int unsigned rounds = 3;

  function new(sea_tb_env env);
    super.new(env, "dir_reset_devmem");
    budget = 300000;
    initial_bias = 8'b0000_0111;
  endfunction

  virtual function void configure();
    super.configure();
    env.ctrl.check_reset_outputs = 1'b1;
  endfunction

  // the window registers again, and the bias the table holds after the reset
  task reopen_window();
    env.apb.write_ok(REG_BIAS_BASE_LO, 32'(TABLE_OFFSET));
    env.apb.write_ok(REG_BIAS_BASE_HI, 32'(TABLE_OFFSET >> 32));
    env.apb.write_ok(REG_DEV_BASE_LO, 32'(DEV_BASE));
    env.apb.write_ok(REG_DEV_BASE_HI, 32'(DEV_BASE >> 32));
    env.apb.write_ok(REG_DEV_LIMIT_LO, 32'(DEV_BASE + DEV_PAGES));
    env.apb.write_ok(REG_DEV_LIMIT_HI, 32'((DEV_BASE + DEV_PAGES) >> 32));
  endtask

  virtual task body();
    sea_axi_item items[$];
    sea_axi_item first[$];
    sea_axi_item item;
    longint started;
    longint reset_cycle;
    logic [LINE_ADDR_W-1:0] line;
    logic [31:0] status;
    bit outstanding;
    open_device_window();
    devmem.read_latency  = 150;
    devmem.write_latency = 150;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned page;
      page = round % 3;

      // dirty lines of a device-bias page, then its flip to host bias with reads behind it
      if (table_bit(page)) begin
        for (int unsigned i = 0; i < 12; i++) begin
          store_line(port_of(i), device_line(page, i), random_line(), item);
        end
      end
      items.delete();
      for (int unsigned i = 0; i < 12; i++) begin
        line = device_line((page + 1 + i % 2) % 3, 16 + i + round * 12);
        touch(line);
        item = i % 3 == 0 ? env.store_item({line, 6'd0}, random_beat()) : env.load_item({line, 6'd0},
                                                                                          2);
        env.masters[port_of(i)].post(item);
        items.push_back(item);
      end
      flip(page, !table_bit(page), started);

      // reset once the master has reads and writes out and the flip is still running
      outstanding = 1'b0;
      repeat (2000) begin
        env.wait_cycles(1);
        if (devmem.reads.size() != 0 && devmem.writes.size() + devmem.aw_waiting.size() != 0) begin
          outstanding = 1'b1;
          break;
        end
      end
      env.apb.read_ok(REG_FLIP_STATUS, status);
      void'(sea_tb_report::check(
          outstanding && status[0],
          test_name,
          $sformatf(
              "round %0d: reset without reads and writes out (%0d, %0d) or with the flip done (0x%0h)",
              round,
              devmem.reads.size(),
              devmem.writes.size(),
              status)
      ));
      reset_cycle = longint'(sea_tb_report::cycle);
      env.hold_reset(4);

      // device memory is the only copy now
      foreach (touched[i]) begin
        if (device.owns(touched[i])) begin
          env.model.restart_line(touched[i]);
        end
      end
      device.direct.delete();
      for (int unsigned p = 0; p < DEV_PAGES; p++) begin
        device.set_table(DEV_BASE + p, table_bit(p));
      end
      env.apb.set_host_window(env.window_base, env.window_limit);
      reopen_window();

      // one access on every port, for the first cycle of link up
      first.delete();
      for (int unsigned p = 0; p < env.ports; p++) begin
        line = device_line(p % 4, 48 + p % 16);
        touch(line);
        item = p % 2 ? env.store_item({line, 6'd0}, random_beat()) : env.load_item({line, 6'd0}, 2);
        env.masters[p].post(item);
        first.push_back(item);
      end
      foreach (first[i]) begin
        first[i].wait_done();
      end
      void'(sea_tb_report::check(
          env.watch.link_reset_ack_cycle > reset_cycle, test_name, "no LinkResetAck after the reset"
      ));
      foreach (first[i]) begin
        void'(sea_tb_report::check(
            first[i].issue_cycle > env.watch.link_reset_ack_cycle &&
                                   first[i].issue_cycle <= env.watch.link_reset_ack_cycle + 2,
            test_name,
            $sformatf(
                "round %0d port %0d: first access accepted at cycle %0d, LinkResetAck at %0d",
                round,
                i,
                first[i].issue_cycle,
                env.watch.link_reset_ack_cycle)
        ));
      end

      // flips run again after the reset
      flip(page, !table_bit(page), started);
      wait_flip();
    end
    devmem.read_latency  = LATENCY;
    devmem.write_latency = LATENCY;
    finish();
  endtask
endclass
