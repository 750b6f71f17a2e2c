// a page flipped to device bias, back to host bias and towards device bias again while the home
// still holds the first BiasGrantAck, so the second BiasAcquire arrives ahead of it
class sea_test_dir_bias_ack_overtake extends sea_test_dbuild_base;
  localparam int unsigned PAGE = 2;
  localparam int unsigned LINES = 8;
  localparam int unsigned PEER_LINES = 4;

  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
  endfunction

  function line_t page_number();
    return line_t'(DEV_BASE + PAGE);
  endfunction

  function void check_okay(sea_axi_item item, string what);
    void'(sea_tb_report::check(
        item.is_write_side() ? item.bresp == RESP_OKAY : item.rresp[0] == RESP_OKAY,
        "dir_bias_ack_overtake",
        $sformatf(
            "%s of line 0x%0h did not get OKAY", what, item.addr[AXI_ADDR_W-1:LINE_OFF_W])
    ));
  endfunction

  task wait_peer();
    repeat (5000) begin
      if (env.host.peer.outstanding() == 0) begin
        return;
      end
      env.wait_cycles(1);
    end
    sea_tb_report::error("dir_bias_ack_overtake", "the peer's operations did not finish");
  endtask

  // engine loads of every line and stores to half of them
  task engine_accesses(string what);
    sea_axi_item item;
    for (int unsigned i = 0; i < LINES; i++) begin
      load_line(port_of(i), device_line(PAGE, i), item);
      check_okay(item, {what, " load"});
      if (i % 2 == 1) begin
        store_line(port_of(i), device_line(PAGE, i), random_line(), item);
        check_okay(item, {what, " store"});
      end
    end
  endtask

  // flip to device bias, whose BiasGrantAck the home takes in but does not act on
  task to_device_held(string what);
    longint started;
    int unsigned grants_before;
    grants_before = device.bias_grants;
    device.hold_bias_grant_ack = 1'b1;
    flip(PAGE, 1'b1, started);
    wait_flip();
    repeat (200) begin
      if (device.ack_held(page_number())) begin
        break;
      end
      env.wait_cycles(1);
    end
    void'(sea_tb_report::check(
        device.bias_grants == grants_before + 1 && table_bit(
            PAGE
        ) && device.ack_held(
            page_number()
        ),
        "dir_bias_ack_overtake",
        $sformatf(
            "%s: BiasGrant %0d, table bit %0d, BiasGrantAck held %0d after the flip to device bias",
            what,
            device.bias_grants - grants_before,
            table_bit(
                PAGE
            ),
            device.ack_held(
                page_number()
            ))
    ));
  endtask

  task to_host(string what);
    longint started;
    flip(PAGE, 1'b0, started);
    wait_flip();
    void'(sea_tb_report::check(
        !table_bit(PAGE), "dir_bias_ack_overtake", {what, ": table keeps device bias"}
    ));
  endtask

  virtual task body();
    sea_axi_item item;
    logic [31:0] status;
    int unsigned retries_before;
    int unsigned overtakes_before;
    int unsigned grants_before;
    longint started;
    open_device_window();

    // host bias: engine stores through the home, the peer's stores to other lines
    for (int unsigned i = 0; i < LINES; i++) begin
      store_line(port_of(i), device_line(PAGE, i), random_line(), item);
      check_okay(item, "host bias store");
    end
    for (int unsigned i = LINES; i < LINES + PEER_LINES; i++) begin
      env.host.peer.start(device_line(PAGE, i), PEER_STORE);
      touch(device_line(PAGE, i));
    end
    wait_peer();

    // first round: a miss of the page and a peer load meet the held ack
    to_device_held("first round");
    engine_accesses("device bias");
    to_host("first round");
    retries_before = device.ack_window_retries;
    item = env.load_item({device_line(PAGE, 1), 6'd0}, 2);
    env.masters[0].post(item);
    env.host.peer.start(device_line(PAGE, LINES), PEER_LOAD);
    repeat (2000) begin
      if (device.ack_window_retries >= retries_before + 2) begin
        break;
      end
      env.wait_cycles(1);
    end
    void'(sea_tb_report::check(
        device.ack_window_retries >= retries_before + 2 && !item.done &&
            env.host.peer.outstanding() != 0,
        "dir_bias_ack_overtake",
        $sformatf(
            "first round: %0d retries before the ack, load done %0d, peer waiting %0d",
            device.ack_window_retries - retries_before,
            item.done,
            env.host.peer.outstanding())
    ));
    device.hold_bias_grant_ack = 1'b0;
    item.wait_done();
    check_okay(item, "load retried before the ack");
    wait_peer();

    // second round: the second BiasAcquire overtakes the held ack and waits for it
    to_device_held("second round");
    to_host("second round");
    overtakes_before = device.acquires_before_ack;
    grants_before = device.bias_grants;
    flip(PAGE, 1'b1, started);
    repeat (5000) begin
      if (device.acquires_before_ack != overtakes_before) begin
        break;
      end
      env.wait_cycles(1);
    end
    void'(sea_tb_report::check(
        device.acquires_before_ack == overtakes_before + 1,
        "dir_bias_ack_overtake",
        "second round: no BiasAcquire arrived while the first BiasGrantAck was held"
    ));
    env.wait_cycles(200);
    env.apb.read_ok(REG_FLIP_STATUS, status);
    void'(sea_tb_report::check(
        device.bias_grants == grants_before && status[0] && !status[1],
        "dir_bias_ack_overtake",
        $sformatf(
            "second round: BiasGrant %0d and FLIP_STATUS 0x%0h before the held ack was taken",
            device.bias_grants - grants_before,
            status)
    ));
    device.hold_bias_grant_ack = 1'b0;
    wait_flip();
    void'(sea_tb_report::check(
        device.bias_grants == grants_before + 1 && table_bit(
            PAGE
        ) && !device.ack_held(
            page_number()
        ),
        "dir_bias_ack_overtake",
        "second round: no BiasGrant or table bit after the held ack was taken"
    ));

    // device bias again, then host bias so that device memory holds every write
    engine_accesses("device bias after the overtake");
    to_host("end");
    finish();
  endtask
endclass

// the master's writes of one line as the memory model sees them
class sea_msg_cex_write_log extends sea_devmem_observer;
  devmem_line_t line;
  devmem_event_t presented[$];
  devmem_event_t issued[$];
  devmem_event_t done[$];

  function void watch(devmem_line_t line);
    this.line = line;
    presented.delete();
    issued.delete();
    done.delete();
  endfunction

  virtual function void devmem_event(devmem_event_t item);
    if (item.line != line) begin
      return;
    end
    case (item.kind)
      DEVMEM_WRITE_PRESENTED: presented.push_back(item);
      DEVMEM_WRITE_ISSUED: issued.push_back(item);
      DEVMEM_WRITE_DONE: done.push_back(item);
      default: begin
      end
    endcase
  endfunction
endclass

// a HostWr of forwarded data is on the master with a slow response while the engine upgrades,
// stores and evicts the line; the victim write must follow the HostWr's response
class sea_test_dir_hostwr_victim_order extends sea_test_dbuild_base;
  localparam int unsigned PAGE = 3;
  localparam int unsigned ROUNDS = 4;
  // the HostWr's write is answered this late, and a write issued after it at once
  localparam int unsigned SLOW_WRITE = 3000;
  localparam int unsigned FAST_WRITE = 4;

  sea_msg_cex_write_log log;
  longint go_cycle;
  bit clean_done;

  function new(sea_tb_env env);
    super.new(env);
    log = new();
    devmem.observers.push_back(log);
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
  endfunction

  // clean of one line through the maintenance registers
  task clean(logic [LINE_ADDR_W-1:0] line);
    logic [31:0] status;
    env.apb.write_ok(REG_MAINT_ADDR_LO, {line[25:0], 6'd0});
    env.apb.write_ok(REG_MAINT_ADDR_HI, 32'(line[LINE_ADDR_W-1:26]));
    env.apb.write_ok(REG_MAINT_LINES, 32'd1);
    go_cycle = longint'(sea_tb_report::cycle);
    env.apb.write_ok(REG_MAINT_CMD, {1'b1, 26'd0, 1'b0, 2'd0, 2'(MAINT_CLEAN)});
    repeat ((SLOW_WRITE + 2000) / 8) begin
      env.apb.read_ok(REG_MAINT_STATUS, status);
      if (status[1]) begin
        void'(sea_tb_report::check(
            !status[2], "dir_hostwr_victim_order", "maintenance clean refused"
        ));
        env.apb.write_ok(REG_MAINT_STATUS, 32'h6);
        env.apb.write_ok(REG_IRQ_STATUS, 32'h1);
        clean_done = 1'b1;
        return;
      end
      env.wait_cycles(8);
    end
    sea_tb_report::error("dir_hostwr_victim_order", "maintenance clean did not finish");
    clean_done = 1'b1;
  endtask

  virtual task body();
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    devmem_line_t memory_line;
    logic [LINE_W-1:0] older;
    logic [LINE_W-1:0] newer;
    bit answered;
    string round_name;
    open_device_window();
    device.peer_from_forward = 1'b1;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      round_name = $sformatf("round %0d", round);
      line = device_line(PAGE, round);
      memory_line = devmem_line_t'(device.offset_of(line) >> 6);
      log.watch(memory_line);

      // the engine holds the line modified
      older = random_line();
      store_line(port_of(round), line, older, item);

      // the peer's load takes the data with SnpShared; the home writes it back with HostWr
      devmem.write_latency = SLOW_WRITE;
      env.host.peer.start(line, PEER_LOAD);
      repeat (2000) begin
        if (log.issued.size() != 0) begin
          break;
        end
        env.wait_cycles(1);
      end
      devmem.write_latency = FAST_WRITE;
      while (env.host.peer.outstanding() != 0) begin
        env.wait_cycles(1);
      end
      void'(sea_tb_report::check(
          log.issued.size() == 1 && log.issued[0].data == older && env.host.home.device_state(
              line
          ) == MESI_S,
          "dir_hostwr_victim_order",
          $sformatf(
              "%s: %0d writes issued, home records the device in %s after the peer's load",
              round_name,
              log.issued.size(),
              state_name(
                  env.host.home.device_state(line)
              ))
      ));

      // upgrade, store and evict while the HostWr's write has no response
      newer = random_line();
      store_line(port_of(round), line, newer, item);
      void'(sea_tb_report::check(
          item.bresp == RESP_OKAY, "dir_hostwr_victim_order", {round_name, ": store not OKAY"}
      ));
      if (round % 2 == 0) begin
        evict(port_of(round + 1), line);
        answered = log.done.size() != 0;
      end else begin
        clean_done = 1'b0;
        fork
          clean(line);
        join_none
        env.wait_cycles(100);
        answered = log.done.size() != 0 && log.done[0].cycle <= go_cycle;
      end
      void'(sea_tb_report::check(
          !answered,
          "dir_hostwr_victim_order",
          $sformatf(
              "%s: the HostWr's write was answered before the line was %s",
              round_name,
              round % 2 ? "cleaned" : "evicted")
      ));

      // both writes on the master, the victim's after the HostWr's response
      repeat (SLOW_WRITE + 2000) begin
        if (log.done.size() >= 2) begin
          break;
        end
        env.wait_cycles(1);
      end
      if (round % 2 == 1) begin
        wait (clean_done);
      end
      void'(sea_tb_report::check(
          log.done.size() == 2 && log.presented.size() == 2 && log.issued.size() == 2,
          "dir_hostwr_victim_order",
          $sformatf(
              "%s: %0d writes presented, %0d issued, %0d answered, expected two",
              round_name,
              log.presented.size(),
              log.issued.size(),
              log.done.size())
      ));
      if (log.done.size() == 2 && log.presented.size() == 2 && log.issued.size() == 2) begin
        void'(sea_tb_report::check(
            log.presented[1].cycle > log.done[0].cycle && log.done[0].data == older &&
                log.done[1].data == newer && log.done[1].strobes == '1,
            "dir_hostwr_victim_order",
            $sformatf(
                "%s: victim write presented at %0d, HostWr answered at %0d, answers in order %0d",
                round_name,
                log.presented[1].cycle,
                log.done[0].cycle,
                log.done[0].data == older && log.done[1].data == newer)
        ));
      end
      void'(sea_tb_report::check(
          devmem.read_line(
              memory_line
          ) == newer,
          "dir_hostwr_victim_order",
          {
            round_name, ": device memory does not hold the engine's store"
          }
      ));
      devmem.write_latency = LATENCY;
    end
    finish();
  endtask
endclass
