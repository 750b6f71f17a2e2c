// snoops that overtake the grant of the same line
class sea_test_dir_snoop_before_grant extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    home.fixed_latency = 1'b0;
    home.delay_min = '{60, 2, 60, 1};
    home.delay_max = '{120, 6, 120, 4};
    home.snoop_race_percent = 100;
    env.host.peer.issue_percent = 0;
  endfunction

  task round(int unsigned index);
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    line = fresh_line(index, index % sea_tb_cfg::banks);
    env.model.init_line(line);
    case (index % 3)
      0: load_line(port_of(index), line, item);
      1: store_line(port_of(index), line, random_line(), item);
      default: begin
        item = env.atomic_item(WOP_FETCH_ADD, {line, 6'd8}, 1'b1, 64'd3);
        env.run_item(port_of(index), item);
        touch(line);
      end
    endcase
  endtask

  virtual task body();
    int unsigned finished;
    int unsigned overtaken;
    finished = 0;
    for (int unsigned i = 0; i < 48; i++) begin
      automatic int unsigned index = i;
      fork
        begin
          round(index);
          finished++;
        end
      join_none
      env.wait_cycles(3);
    end
    wait (finished == 48);

    // a snoop counts when it arrived before the grant of the request it names
    overtaken = 0;
    foreach (env.watch.snoops[s]) begin
      foreach (env.watch.requests[r]) begin
        if (env.watch.snoops[s].grant_pending &&
            env.watch.requests[r].tag == env.watch.snoops[s].grant_tag &&
            env.watch.requests[r].line == env.watch.snoops[s].line &&
            env.watch.requests[r].cycle < env.watch.snoops[s].arrival &&
            env.watch.requests[r].answered > env.watch.snoops[s].arrival) begin
          overtaken++;
        end
      end
    end
    sea_tb_report::info("test", $sformatf("%0d snoops arrived before their grant", overtaken));
    void'(sea_tb_report::check(
        overtaken >= 8, "test", $sformatf("only %0d snoops overtook their grant", overtaken)
    ));
    env.host.home.snoop_race_percent = 0;
    env.final_readback(touched);
  endtask
endclass

// snoops to a dirty line that sits in the victim buffer
class sea_test_dir_snoop_victim extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
  endfunction

  task round(int unsigned index);
    sea_axi_item item;
    sea_axi_item fillers[$];
    logic [LINE_ADDR_W-1:0] victim;
    int snoop;
    int unsigned port;
    longint since;
    int unsigned bank;
    port   = port_of(index);
    bank   = index % sea_tb_cfg::banks;
    victim = env.conflict_line(0, bank, index + 1);
    env.model.init_line(victim);
    store_line(port, victim, random_line(), item);

    // a bank with fewer mshrs than ways cannot choose the victim while its misses wait for
    // credits, so there the writeback leaves and the home holds back its WbAck instead
    if (index % 2 == 1 || sea_tb_cfg::mshrs / sea_tb_cfg::banks < sea_tb_cfg::ways) begin
      acknowledged_late(index, victim);
      touch(victim);
      return;
    end

    // take every request credit, so the eviction's writeback cannot leave
    env.host.home.starve_max_cycles = 1000000;
    env.host.home.starve_percent[D2H_REQ] = 100;
    for (int unsigned i = 0; i < D2H_REQ_CREDITS; i++) begin
      item = env.load_item({fresh_line(index * 32 + i, (bank + 1) % sea_tb_cfg::banks), 6'd0}, 2);
      item.check_data = 1'b1;
      env.masters[port_of(i)].post(item);
      fillers.push_back(item);
    end
    foreach (fillers[i]) begin
      fillers[i].wait_done();
    end
    fillers.delete();

    // fill the set so the dirty line goes to the victim buffer
    for (int unsigned i = 0; i < sea_tb_cfg::ways; i++) begin
      item = env.load_item({env.conflict_line(i + 1, bank, index + 1), 6'd0}, 2);
      env.masters[port_of(i)].post(item);
      fillers.push_back(item);
    end
    env.wait_cycles(60);

    since = longint'(sea_tb_report::cycle);
    env.host.peer.start(victim, index % 2 ? PEER_STORE : PEER_LOAD);
    sea_test_steps::wait_snoop(env, victim, since, 400, snoop);
    if (sea_tb_report::check(
            snoop >= 0, "test", $sformatf("no snoop answered for line 0x%0h", victim)
        )) begin
      watch_snoop_t answer;
      answer = env.watch.snoops[snoop];
      void'(sea_tb_report::check(
          answer.answer == SRSP_I_FWD_M,
          "test",
          $sformatf(
              "%s to victim line 0x%0h answered %s, expected RspIFwdM",
              snoop_name(
                  answer.op
              ),
              victim,
              snoop_response_name(
                  answer.answer
              ))
      ));
      void'(sea_tb_report::check(
          env.watch.count_requests(
              victim, since
          ) == 0,
          "test",
          "device request for the victim line during the round"
      ));
      foreach (env.watch.requests[r]) begin
        if (env.watch.requests[r].line == victim && env.watch.requests[r].cycle >= since &&
            env.watch.requests[r].op == DREQ_DIRTY_EVICT) begin
          void'(sea_tb_report::check(
              env.watch.requests[r].cycle > answer.answered,
              "test",
              "writeback left before the snoop answer"
          ));
        end
      end
    end
    env.host.home.starve_percent[D2H_REQ] = 0;
    env.host.home.starve_left[D2H_REQ] = 0;
    foreach (fillers[i]) begin
      fillers[i].wait_done();
    end
    touch(victim);
  endtask

  // the victim entry waits for its WbAck when the snoop comes
  task acknowledged_late(int unsigned index, logic [LINE_ADDR_W-1:0] victim);
    sea_axi_item item;
    int snoop;
    int evict;
    longint since;
    int unsigned bank;
    bank = index % sea_tb_cfg::banks;
    since = longint'(sea_tb_report::cycle);
    env.host.home.writeback_delay = 600;

    // pseudo-LRU picks the untouched line within a few fills of its set
    evict = -1;
    for (int unsigned i = 0; i < 3 * sea_tb_cfg::ways && evict < 0; i++) begin
      env.model.init_line(env.conflict_line(i + 1, bank, index + 1));
      item = env.load_item({env.conflict_line(i + 1, bank, index + 1), 6'd0}, 2);
      env.run_item(port_of(i), item);
      env.wait_cycles(8);
      foreach (env.watch.requests[r]) begin
        if (env.watch.requests[r].line == victim && env.watch.requests[r].cycle >= since &&
            env.watch.requests[r].op == DREQ_DIRTY_EVICT) begin
          evict = r;
        end
      end
    end
    if (sea_tb_report::check(
            evict >= 0, "test", $sformatf("line 0x%0h was never written back", victim)
        )) begin
      env.wait_cycles(4);
      since = longint'(sea_tb_report::cycle);
      env.host.peer.start(victim, index % 4 < 2 ? PEER_STORE : PEER_LOAD);
      sea_test_steps::wait_snoop(env, victim, since, 400, snoop);
      if (sea_tb_report::check(
              snoop >= 0, "test", $sformatf("no snoop answered for line 0x%0h", victim)
          )) begin
        void'(sea_tb_report::check(
            env.watch.snoops[snoop].answer == SRSP_I_FWD_M,
            "test",
            $sformatf(
                "%s to line 0x%0h waiting for its WbAck answered %s, expected RspIFwdM",
                snoop_name(
                    env.watch.snoops[snoop].op
                ),
                victim,
                snoop_response_name(
                    env.watch.snoops[snoop].answer
                ))
        ));
        void'(sea_tb_report::check(
            env.watch.requests[evict].answered < 0 ||
                env.watch.requests[evict].answered > env.watch.snoops[snoop].arrival,
            "test",
            "WbAck arrived before the snoop, so the victim entry was not tested"
        ));
      end
    end

    // the home looks at a held writeback again only while a delay is set
    if (evict >= 0) begin
      repeat (2000) begin
        if (env.watch.requests[evict].answered >= 0) begin
          break;
        end
        @(posedge env.ctrl.clk);
      end
      void'(sea_tb_report::check(
          env.watch.requests[evict].answered >= 0,
          "test",
          $sformatf(
              "no WbAck for the writeback of line 0x%0h", victim)
      ));
    end
    env.host.home.writeback_delay = 0;
  endtask

  virtual task body();
    for (int unsigned i = 0; i < 8; i++) begin
      round(i);
    end
    env.final_readback(touched);
  endtask
endclass

// many snoops at once, including held ones behind upgrades
class sea_test_dir_snoop_burst extends sea_test_base;
  int unsigned line_count = 40;

  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b0;
    env.host.home.delay_min = '{10, 1, 10, 1};
    env.host.home.delay_max = '{40, 3, 40, 3};
  endfunction

  task device_stores(int unsigned base);
    sea_axi_item items[$];
    for (int unsigned i = 0; i < line_count; i++) begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      line = fresh_line(base + i, i % sea_tb_cfg::banks);
      env.model.init_line(line);
      touch(line);
      item = new();
      item.kind = AXI_WRITE;
      item.addr = {line, 6'd0};
      item.len = 8'd1;
      item.wdata.push_back(random_beat());
      item.wdata.push_back(random_beat());
      item.wstrb.push_back('1);
      item.wstrb.push_back('1);
      env.masters[port_of(i)].post(item);
      items.push_back(item);
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end
  endtask

  virtual task body();
    int unsigned before_count;
    sea_axi_item items[$];

    // a burst of snoops to dirty lines
    device_stores(0);
    before_count = env.watch.snoops.size();
    for (int unsigned i = 0; i < line_count; i++) begin
      env.host.peer.start(fresh_line(i, i % sea_tb_cfg::banks), i % 2 ? PEER_STORE : PEER_LOAD);
    end
    env.wait_cycles(600);
    void'(sea_tb_report::check(
        env.watch.snoops.size() - before_count >= line_count,
        "test",
        $sformatf(
            "%0d snoops for %0d lines", env.watch.snoops.size() - before_count, line_count)
    ));

    // upgrades raced by snoops: shared copies first, then stores
    for (int unsigned i = 0; i < line_count; i++) begin
      sea_axi_item item;
      item = env.load_item({fresh_line(i, i % sea_tb_cfg::banks), 6'd0}, 2);
      env.masters[port_of(i)].post(item);
      items.push_back(item);
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end
    env.host.home.snoop_race_percent = 100;
    before_count = env.watch.snoops.size();
    device_stores(0);
    env.host.home.snoop_race_percent = 0;
    env.wait_cycles(400);
    void'(sea_tb_report::check(
        env.watch.snoops.size() > before_count, "test", "no snoop raced the upgrades"
    ));
    env.final_readback(touched);
  endtask
endclass

// a GrantPending snoop that names a grant the device has already used and dropped
class sea_test_dir_stale_grant_pending extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    env.host.peer.issue_percent = 0;
    home.grant_e_percent = 100;
    home.fixed_latency = 1'b0;
    home.delay_min = '{20, 1, 20, 1};
    home.delay_max = '{40, 3, 40, 4};
  endfunction

  // the old grant's slot must stay unused, or the home clears GrantPending (its rule 4): the
  // line takes the second slot while another miss holds the first, and the fills run one at a time
  task round(int unsigned index);
    sea_axi_item item;
    sea_axi_item first;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned bank;
    int unsigned set;
    bank = index % sea_tb_cfg::banks;
    set  = 16 + index;
    line = env.conflict_line(0, bank, set);
    env.model.init_line(line);
    env.model.init_line(fresh_line(300 + index, bank));
    first = env.load_item({fresh_line(300 + index, bank), 6'd0}, 2);
    env.masters[port_of(index+1)].post(first);
    env.wait_cycles(2);
    load_line(port_of(index), line, item);
    first.wait_done();

    // silent eviction by clean fills of the same set
    for (int unsigned i = 0; i < sea_tb_cfg::ways; i++) begin
      env.model.init_line(env.conflict_line(i + 1, bank, set));
      load_line(port_of(i), env.conflict_line(i + 1, bank, set), item);
    end

    // miss again while the home snoops with the old grant named
    item = env.load_item({line, 6'd0}, 2);
    env.masters[port_of(index)].post(item);
    env.wait_cycles(index % 4);
    env.host.peer.start(line, PEER_STORE);
    item.wait_done();
    env.wait_cycles(100);
  endtask

  virtual task body();
    int unsigned late;
    int unsigned stale;
    for (int unsigned i = 0; i < 12; i++) begin
      round(i);
    end
    stale = sea_test_steps::stale_grant_pending(env, late);
    sea_tb_report::info("test", $sformatf("%0d snoops named a stale grant, %0d late", stale, late));
    void'(sea_tb_report::check(
        stale >= 3, "test", $sformatf("only %0d snoops named a stale grant", stale)
    ));
    env.final_readback(touched);
  endtask
endclass

// a flood of snoops into one bank while the ports keep hitting it
class sea_test_dir_snoop_flood extends sea_test_base;
  int unsigned flood_lines = 192;
  int unsigned hot_lines = 8;
  int unsigned window = 600;
  bit hammering;
  longint unsigned completed_at[longint];

  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    env.host.peer.issue_percent = 0;
    home.fixed_latency = 1'b0;
    home.delay_min = '{10, 1, 10, 1};
    home.delay_max = '{30, 1, 30, 1};
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].rready_pct = 100;
      env.masters[p].max_reads  = 16;
      env.masters[p].id_count   = 16;
    end
  endfunction

  function longint unsigned completed_reads();
    longint unsigned total;
    total = 0;
    foreach (env.masters[p]) begin
      total += env.masters[p].completed_reads;
    end
    return total;
  endfunction

  // port completions sampled every cycle, so any window can be measured afterwards
  task sample ();
    while (hammering) begin
      @(posedge env.ctrl.clk);
      completed_at[longint'(sea_tb_report::cycle)] = completed_reads();
    end
  endtask

  task hammer(int unsigned port, logic [LINE_ADDR_W-1:0] hot[$]);
    while (hammering) begin
      sea_axi_item item;
      item = env.load_item({hot[$urandom%hot.size()], 6'($urandom % 2 * 32)});
      env.masters[port].post(item);
    end
  endtask

  // the sampler may run before or after the cycle count moves, so take the nearest sample
  function longint unsigned completed_by(longint cycle);
    for (longint c = cycle; c > cycle - 4; c--) begin
      if (completed_at.exists(c)) begin
        return completed_at[c];
      end
    end
    sea_tb_report::error("test", $sformatf("no completion sample near cycle %0d", cycle));
    return 0;
  endfunction

  function longint unsigned completions(longint first, longint last);
    return completed_by(last) - completed_by(first);
  endfunction

  virtual task body();
    logic [LINE_ADDR_W-1:0] flood[$];
    logic [LINE_ADDR_W-1:0] hot[$];
    sea_axi_item items[$];
    sea_axi_item item;
    int unsigned first_snoop;
    longint first_arrival;
    longint last_arrival;
    longint idle_start;
    real idle_rate;
    real port_rate;
    real snoop_rate;
    longint unsigned done;
    longint needed;

    // the device holds every flood line clean, and the hot lines modified, all in bank 0
    for (int unsigned i = 0; i < flood_lines; i++) begin
      flood.push_back(fresh_line(i, 0));
      env.model.init_line(flood[i]);
      item = env.load_item({flood[i], 6'd0}, 2);
      env.masters[port_of(i)].post(item);
      items.push_back(item);
      if (i % 8 == 0) begin
        touch(flood[i]);
      end
    end
    for (int unsigned i = 0; i < hot_lines; i++) begin
      hot.push_back(fresh_line(1000 + i, 0));
      env.model.init_line(hot[i]);
      store_line(port_of(i), hot[i], random_line(), item);
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end

    hammering = 1'b1;
    fork
      sample ();
    join_none
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        hammer(port, hot);
      join_none
    end

    // hit rate without snoops, for reference
    env.wait_cycles(200);
    idle_start = longint'(sea_tb_report::cycle);
    env.wait_cycles(window);
    idle_rate   = real'(completions(idle_start, idle_start + window)) / real'(window);

    // the peer takes every flood line at once, so snoops arrive as fast as credits allow
    first_snoop = env.watch.snoops.size();
    foreach (flood[i]) begin
      env.host.peer.start(flood[i], PEER_STORE);
    end
    while (env.host.peer.outstanding() != 0) begin
      @(posedge env.ctrl.clk);
    end
    env.wait_cycles(20);
    hammering = 1'b0;
    env.wait_ports_idle();

    void'(sea_tb_report::check(
        env.watch.snoops.size() - first_snoop == flood_lines,
        "test",
        $sformatf(
            "%0d snoops for %0d flood lines", env.watch.snoops.size() - first_snoop, flood_lines)
    ));
    if (env.watch.snoops.size() - first_snoop < 2) begin
      return;
    end
    first_arrival = env.watch.snoops[first_snoop].arrival;
    last_arrival = env.watch.snoops[env.watch.snoops.size()-1].arrival;
    snoop_rate = real'(flood_lines - 1) / real'(last_arrival - first_arrival);
    done = completions(first_arrival, last_arrival);
    port_rate = real'(done) / real'(last_arrival - first_arrival);
    figure("snoop_flood_snoops", snoop_rate, "snoops/cycle");
    figure("snoop_flood_port", port_rate, "accesses/cycle");
    figure("snoop_flood_port_idle", idle_rate, "accesses/cycle");

    // the flood must come at least as fast as the snoop bound lets the credits turn over
    void'(sea_tb_report::check(
        snoop_rate >= real'(H2D_SNP_CREDITS) / real'(SNOOP_BOUND_CYCLES),
        "test",
        $sformatf(
            "flood of %0.3f snoops a cycle is thinner than %0d credits per %0d cycles",
            snoop_rate,
            H2D_SNP_CREDITS,
            SNOOP_BOUND_CYCLES)
    ));

    // one slot in four for the waiting port requests, less one request at each edge
    needed = longint'(last_arrival - first_arrival) / 4 - 2;
    void'(sea_tb_report::check(
        longint'(done) >= needed,
        "test",
        $sformatf(
            "%0d port hits in the %0d cycles of the flood, at least %0d expected",
            done,
            last_arrival - first_arrival,
            needed)
    ));
    foreach (hot[i]) begin
      touch(hot[i]);
    end
    env.final_readback(touched);
  endtask
endclass
