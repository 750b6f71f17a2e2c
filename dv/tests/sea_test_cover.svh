// link requests of one line since a cycle, by opcode
class sea_cover_steps;
  static function int unsigned requests_of(sea_tb_env env, logic [LINE_ADDR_W-1:0] line,
                                           longint since, d2h_req_op_e op);
    int unsigned count = 0;
    foreach (env.watch.requests[r]) begin
      if (env.watch.requests[r].line == line && env.watch.requests[r].cycle >= since &&
          env.watch.requests[r].op == op) begin
        count++;
      end
    end
    return count;
  endfunction
endclass

// a store to a line held shared sends Upgrade and installs M on GrantM
class sea_test_dir_upgrade_shared extends sea_test_base;
  int unsigned rounds = 4;

  function new(sea_tb_env env);
    super.new(env);
    budget = 100000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 60;
    env.host.home.grant_e_percent = 0;
  endfunction

  virtual task body();
    for (int unsigned k = 0; k < rounds; k++) begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      longint since;
      int unsigned upgrades;
      int unsigned owns;
      line = fresh_line(7100 + k, k % sea_tb_cfg::banks);
      env.model.init_line(line);
      load_line(port_of(k), line, item);

      // the store finds S and asks for ownership without data
      since = longint'(sea_tb_report::cycle);
      if (k % 2 == 0) begin
        item = env.store_item({line, 6'(32 * (k / 2 % 2))}, random_beat(), $urandom);
      end else begin
        item = env.atomic_item(WOP_SWAP, {line, 6'(8 * k)}, 1'b1, {$urandom, $urandom});
      end
      env.run_item(port_of(k + 1), item);
      env.wait_cycles(10);
      upgrades = sea_cover_steps::requests_of(env, line, since, DREQ_UPGRADE);
      owns = sea_cover_steps::requests_of(env, line, since, DREQ_RD_OWN) +
          sea_cover_steps::requests_of(env, line, since, DREQ_RD_SHARED);
      void'(sea_tb_report::check(
          upgrades == 1 && owns == 0,
          "test",
          $sformatf(
              "round %0d: %0d Upgrade and %0d read requests for a store to a shared line",
              k,
              upgrades,
              owns)
      ));
      void'(sea_tb_report::check(
          env.host.home.device_state(
              line
          ) == MESI_M,
          "test",
          $sformatf(
              "round %0d: home records %s for the device after GrantM",
              k,
              env.host.home.device_state(
                  line
              ).name())
      ));

      // the M copy hits: no further request, and the model checks the stored value
      since = longint'(sea_tb_report::cycle);
      load_line(port_of(k + 2), line, item);
      item = env.store_item({line, 6'd0}, random_beat(), 32'h0000_00ff);
      env.run_item(port_of(k), item);
      load_line(port_of(k + 3), line, item);
      void'(sea_tb_report::check(
          sea_cover_steps::requests_of(
              env, line, since, DREQ_UPGRADE
          ) + sea_cover_steps::requests_of(
              env, line, since, DREQ_RD_OWN
          ) + sea_cover_steps::requests_of(
              env, line, since, DREQ_RD_SHARED
          ) == 0,
          "test",
          $sformatf(
              "round %0d: the modified line missed again", k)
      ));

      // the second agent reads the line, which forwards the device data
      env.host.peer.start(line_t'(line), PEER_LOAD);
      env.quiesce();
    end
    env.final_readback(touched);
  endtask
endclass

// a clean line with a double-bit data error is evicted silently and refetched intact
class sea_test_dir_clean_victim_dbe extends sea_test_error_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    sea_axi_item item;
    sea_axi_item fillers[$];
    logic [31:0] ce;
    logic [31:0] ue;
    logic [31:0] status;
    logic [LINE_ADDR_W-1:0] line;
    longint unsigned poisoned_before;
    longint since;
    int unsigned bank;
    int unsigned set;
    int unsigned writebacks;
    string what;
    for (int unsigned k = 0; k < 3; k++) begin
      bank = k % sea_tb_cfg::banks;
      set  = 70 + k;
      line = env.conflict_line(0, bank, set);
      what = $sformatf("clean victim %0d", k);
      env.model.init_line(line);
      clear_error_log();
      error_counts(ce, ue);

      // the fill writes the bad word, and the line stays E
      inject(1'b1, 1'b1, 1'b0, 4 + k, 21, bank, 3 + k);
      since = longint'(sea_tb_report::cycle);
      load_line(port_of(k), line, item);
      expect_applied(what);
      poisoned_before = env.watch.poisoned_writeback_beats;

      // evict it
      for (int unsigned i = 1; i <= sea_tb_cfg::ways; i++) begin
        env.model.init_line(env.conflict_line(i, bank, set));
        touch(env.conflict_line(i, bank, set));
        item = env.load_item({env.conflict_line(i, bank, set), 6'd0}, 2);
        env.masters[port_of(i)].post(item);
        fillers.push_back(item);
      end
      foreach (fillers[i]) begin
        fillers[i].wait_done();
      end
      fillers.delete();
      env.wait_cycles(200);
      writebacks = sea_cover_steps::requests_of(env, line, since, DREQ_DIRTY_EVICT) +
          sea_cover_steps::requests_of(env, line, since, DREQ_WB_CLEAN);
      void'(sea_tb_report::check(
          writebacks == 0 && env.watch.poisoned_writeback_beats == poisoned_before,
          "test",
          $sformatf(
              "%s: %0d writebacks and %0d poisoned beats for a clean eviction",
              what,
              writebacks,
              env.watch.poisoned_writeback_beats - poisoned_before)
      ));
      expect_counts(ce, ue, 0, 0, {what, " after the eviction"});
      env.apb.read_ok(REG_ERR_STATUS, status);
      void'(sea_tb_report::check(
          !status[0], "test", $sformatf("%s: ERR_STATUS 0x%0h after the eviction", what, status)
      ));

      // the reload misses and reads the home copy
      since = longint'(sea_tb_report::cycle);
      load_line(port_of(k + 1), line, item);
      void'(sea_tb_report::check(
          item.rresp[0] == 2'(RESP_OKAY) && sea_cover_steps::requests_of(
              env, line, since, DREQ_RD_SHARED
          ) + sea_cover_steps::requests_of(
              env, line, since, DREQ_RD_OWN
          ) == 1,
          "test",
          $sformatf(
              "%s: reload answered %0d and not read once from the home", what, item.rresp[0])
      ));
      load_line(port_of(k + 2), line, item);
      expect_counts(ce, ue, 0, 0, {what, " after the reload"});
    end
    env.final_readback(touched);
  endtask
endclass

// a walker probe that meets a poisoned line ends its branch; demand access gets SLVERR
class sea_test_dir_walker_poison extends sea_test_prefetch_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 160;
  endfunction

  task hint(logic [LINE_ADDR_W-1:0] base, int unsigned stream);
    sea_axi_item item;
    logic [15:0] next_only[$];
    next_only = '{16'd0};
    item = hint_item(pointer_of(base), next_only, 15, stream);
    env.run_item(0, item);
    void'(sea_tb_report::check(
        item.bresp == 2'(RESP_OKAY), "test", $sformatf("hint answered %0d", item.bresp)
    ));
  endtask

  virtual task body();
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] clean_node;
    logic [LINE_ADDR_W-1:0] clean_child;
    logic [LINE_ADDR_W-1:0] bad_node;
    logic [LINE_ADDR_W-1:0] bad_child;
    line_data_t data;
    longint since;
    set_pf_ctrl(1'b0, 1'b1, 4, 255);
    clear_counters();

    // the same two-node list, clean, is walked to its child
    clean_node  = scattered_line();
    clean_child = scattered_line();
    write_node(clean_node, pointer_of(clean_child), 64'd0);
    write_node(clean_child, 64'd0, 64'd0);
    since = longint'(sea_tb_report::cycle);
    hint(clean_node, 9);
    env.wait_cycles(1500);
    void'(sea_tb_report::check(
        link_reads(
            clean_node, since
        ) == 1 && link_reads(
            clean_child, since
        ) == 1,
        "test",
        $sformatf(
            "clean list: %0d reads of the node, %0d of its child",
            link_reads(
                clean_node, since
            ),
            link_reads(
                clean_child, since
            ))
    ));

    // the node line is poisoned in host memory, so the probe's fill carries poison
    bad_node  = scattered_line();
    bad_child = scattered_line();
    write_node(bad_child, 64'd0, 64'd0);
    data = line_data_t'(random_line());
    data[63:0] = pointer_of(bad_child);
    data[127:64] = 64'd0;
    env.host.home.write_memory(line_t'(bad_node), data, 1'b1);
    clear_error_log();
    since = longint'(sea_tb_report::cycle);
    hint(bad_node, 10);
    env.wait_cycles(1500);
    void'(sea_tb_report::check(
        link_reads(
            bad_node, since
        ) == 1 && link_reads(
            bad_child, since
        ) == 0,
        "test",
        $sformatf(
            "poisoned node: %0d reads of the node, %0d of the child it names",
            link_reads(
                bad_node, since
            ),
            link_reads(
                bad_child, since
            ))
    ));

    // the prefetched line keeps its poison: a demand load hits it and gets SLVERR
    since = longint'(sea_tb_report::cycle);
    item = env.load_item({bad_node, 6'd0}, 2);
    item.allowed_resp.push_back(2'(RESP_SLVERR));
    env.run_item(0, item);
    void'(sea_tb_report::check(
        link_reads(
            bad_node, since
        ) == 0,
        "test",
        "poisoned node: the demand load missed the prefetched line"
    ));
    expect_error_record(ERR_POISON, bad_node, "poisoned node");

    // the clean list's lines read back as the model holds them
    env.model.init_line(clean_node);
    env.model.init_line(clean_child);
    touch(clean_node);
    touch(clean_child);
    env.final_readback(touched);
  endtask
endclass

// a second reset while the link reset waits for LinkResetAck
class sea_test_dir_reset_link_reset extends sea_test_base;
  int unsigned ack_delay = 1500;

  function new(sea_tb_env env);
    super.new(env);
    budget = 100000;
  endfunction

  virtual function void configure();
    env.ctrl.check_reset_outputs = 1'b1;
    env.host.peer.issue_percent  = 0;
  endfunction

  // STATUS and the port ready outputs while LinkResetAck is held back
  task expect_link_down(string what);
    logic [31:0] status;
    bit ready;
    env.apb.read_ok(REG_STATUS, status);
    ready = 1'b0;
    for (int unsigned p = 0; p < env.ports; p++) begin
      if (sea_tb_vifs::axi[p].arready === 1'b1 || sea_tb_vifs::axi[p].awready === 1'b1) begin
        ready = 1'b1;
      end
    end
    void'(sea_tb_report::check(
        status[1:0] == 2'b01 && !ready,
        "test",
        $sformatf(
            "%s: STATUS 0x%08h, a port ready %0d before LinkResetAck", what, status, ready)
    ));
  endtask

  task wait_link_resets(int unsigned count, string what);
    longint start;
    start = longint'(sea_tb_report::cycle);
    while (env.host.home.link_resets < count &&
           longint'(sea_tb_report::cycle) - start < longint'(env.link_up_timeout)) begin
      env.wait_cycles(1);
    end
    void'(sea_tb_report::check(
        env.host.home.link_resets == count,
        "test",
        $sformatf(
            "%s: %0d LinkReset messages, expected %0d", what, env.host.home.link_resets, count)
    ));
  endtask

  virtual task body();
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] owned[$];
    logic [LINE_ADDR_W-1:0] after[$];
    longint first_reset;
    bit up;

    // lines the device holds modified when the link resets
    for (int unsigned i = 0; i < 6; i++) begin
      owned.push_back(fresh_line(7200 + i, i % sea_tb_cfg::banks));
      env.model.init_line(owned[i]);
      store_line(port_of(i), owned[i], random_line(), item);
    end
    env.wait_ports_idle();

    // reset, then reset again while the home holds LinkResetAck back
    env.host.home.link_reset_ack_delay = ack_delay;
    first_reset = longint'(sea_tb_report::cycle);
    env.hold_reset(8);
    wait_link_resets(2, "first reset");
    env.wait_cycles(40);
    expect_link_down("link reset after the first reset");
    env.hold_reset(6);
    void'(sea_tb_report::check(
        env.watch.link_reset_ack_cycle < first_reset,
        "test",
        $sformatf(
            "a LinkResetAck at cycle %0d came between the first reset at %0d and the second",
            env.watch.link_reset_ack_cycle,
            first_reset)
    ));

    // the second sweep ends in a new LinkReset, and the link stays down until its ack
    env.apb.set_host_window(env.window_base, env.window_limit);
    wait_link_resets(3, "second reset");
    env.wait_cycles(ack_delay / 2);
    expect_link_down("link reset after the second reset");
    env.apb.wait_status(1, 2 * ack_delay, up);
    void'(sea_tb_report::check(up, "test", "no link up after the second reset"));
    void'(sea_tb_report::check(
        env.host.home.link_resets == 3,
        "test",
        $sformatf(
            "%0d LinkReset messages after bring-up and two resets", env.host.home.link_resets)
    ));
    env.host.home.link_reset_ack_delay = 0;

    // the home poisoned what the device owned, and fresh lines work as before
    foreach (owned[i]) begin
      void'(sea_tb_report::check(
          env.model.line_poisoned.exists(
              owned[i]
          ),
          "test",
          $sformatf(
              "line 0x%0h owned at the reset is not poisoned at the home", owned[i])
      ));
      item = env.load_item({owned[i], 6'd0}, 2);
      item.allowed_resp.push_back(2'(RESP_SLVERR));
      env.run_item(port_of(i), item);
    end
    for (int unsigned i = 0; i < 6; i++) begin
      after.push_back(fresh_line(7300 + i, i % sea_tb_cfg::banks));
      env.model.init_line(after[i]);
      store_line(port_of(i), after[i], random_line(), item);
      void'(sea_tb_report::check(
          item.bresp == 2'(RESP_OKAY),
          "test",
          $sformatf(
              "store after the resets answered %0d", item.bresp)
      ));
      load_line(port_of(i + 1), after[i], item);
    end
    env.final_readback(after);
  endtask
endclass
