// back-to-back misses to one line from several ports allocate one request
class sea_test_dir_same_line_two_ports extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 150000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
    end
  endfunction

  virtual task body();
    int unsigned sources;
    sources = env.ports < 2 ? 2 : env.ports;
    for (int unsigned round = 0; round < 32; round++) begin
      sea_axi_item items[$];
      logic [LINE_ADDR_W-1:0] line;
      bit mixed;
      line = fresh_line(round, round % sea_tb_cfg::banks);
      env.model.init_line(line);
      touch(line);
      mixed = round % 2;
      @(posedge env.ctrl.clk);
      for (int unsigned s = 0; s < sources; s++) begin
        sea_axi_item item;
        if (mixed && s == 1) begin
          item = env.store_item({line, 6'd32}, random_beat(), 32'h0f0f_0f0f);
        end else begin
          item = env.load_item({line, 6'(s % 2 * 32)});
        end
        env.masters[port_of(s)].post(item);
        items.push_back(item);
      end
      foreach (items[i]) begin
        items[i].wait_done();
      end
      if (mixed) begin
        void'(sea_tb_report::check(
            env.watch.count_requests(
                line
            ) inside {1, 2},
            "test",
            $sformatf(
                "line 0x%0h: %0d requests for a load and a store",
                line,
                env.watch.count_requests(
                    line
                ))
        ));
      end else begin
        void'(sea_tb_report::check(
            env.watch.count_requests(
                line
            ) == 1,
            "test",
            $sformatf(
                "line 0x%0h: %0d requests for %0d simultaneous loads",
                line,
                env.watch.count_requests(
                    line
                ),
                sources)
        ));
      end
    end
    env.final_readback(touched);
  endtask
endclass

// atomics from every port make progress against a peer that keeps taking the line
class sea_test_dir_atomic_contention extends sea_test_base;
  int unsigned per_port = 40;

  function new(sea_tb_env env);
    super.new(env);
    budget = 300000;
  endfunction

  virtual function void configure();
    sea_peer_agent peer;
    peer = env.host.peer;
    peer.issue_percent = 30;
    peer.load_weight = 100;
    peer.store_weight = 0;
    peer.atomic_weight = 0;
    peer.evict_percent = 10;
    env.host.home.fixed_latency = 1'b0;
    env.host.home.delay_max = '{40, 10, 40, 10};
  endfunction

  virtual task body();
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_W-1:0] initial_data;
    logic [63:0] initial_wide;
    logic [31:0] initial_narrow;
    logic [63:0] wide_seen[$];
    logic [31:0] narrow_seen[$];
    sea_axi_item all[$];
    sea_axi_item item;
    int unsigned total;
    line = env.contiguous_line(0);
    env.model.init_line(line);
    touch(line);
    initial_data   = env.source.initial_line(line);
    initial_wide   = initial_data[63:0];
    initial_narrow = initial_data[16*8+:32];
    env.host.peer.set_pool('{line});

    for (int unsigned n = 0; n < per_port; n++) begin
      for (int unsigned p = 0; p < env.ports; p++) begin
        item = env.atomic_item(WOP_FETCH_ADD, {line, 6'd0}, 1'b1, 64'd1);
        env.masters[p].post(item);
        all.push_back(item);
        item = env.atomic_item(WOP_FETCH_ADD, {line, 6'd16}, 1'b0, 64'd1);
        env.masters[p].post(item);
        all.push_back(item);
      end
    end
    foreach (all[i]) begin
      all[i].wait_done();
      if (all[i].size == 3'd3) begin
        wide_seen.push_back(env.atomic_old(all[i]));
      end else begin
        narrow_seen.push_back(32'(env.atomic_old(all[i])));
      end
    end

    // every add saw a distinct value, so the old values are one run
    total = per_port * env.ports;
    wide_seen.sort();
    narrow_seen.sort();
    foreach (wide_seen[i]) begin
      if (wide_seen[i] != initial_wide + i) begin
        sea_tb_report::error("test", $sformatf(
                             "64-bit add %0d of %0d saw 0x%0h, expected 0x%0h",
                             i,
                             total,
                             wide_seen[i],
                             initial_wide + i
                             ));
        break;
      end
    end
    foreach (narrow_seen[i]) begin
      if (narrow_seen[i] != initial_narrow + 32'(i)) begin
        sea_tb_report::error("test", $sformatf(
                             "32-bit add %0d of %0d saw 0x%0h, expected 0x%0h",
                             i,
                             total,
                             narrow_seen[i],
                             initial_narrow + 32'(i)
                             ));
        break;
      end
    end
    void'(sea_tb_report::check(
        wide_seen.size() == total && narrow_seen.size() == total, "test", "atomic count"
    ));

    load_line(0, line, item);
    void'(sea_tb_report::check(
        item.rdata[0][63:0] == initial_wide + total &&
                               item.rdata[0][16*8+:32] == initial_narrow + 32'(total),
        "test",
        $sformatf(
            "final sums 0x%0h and 0x%0h", item.rdata[0][63:0], item.rdata[0][16*8+:32])
    ));
    void'(sea_tb_report::check(env.counts.snoops > 0, "test", "the peer never took the line"));
    env.final_readback(touched);
  endtask
endclass

// hits to one bank every cycle while misses and snoops need the same bank and others
class sea_test_dir_hot_bank extends sea_test_base;
  bit hammering;

  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
      env.masters[p].rready_pct = 100;
      env.masters[p].bready_pct = 100;
    end
  endfunction

  virtual task body();
    logic [LINE_ADDR_W-1:0] hot[$];
    logic [LINE_ADDR_W-1:0] snooped[$];
    sea_axi_item item;
    int unsigned done_count;
    int unsigned miss_port;
    int unsigned other_bank;
    longint started;
    longint unsigned hits_before;
    longint unsigned hits_during_misses;

    other_bank = sea_tb_cfg::banks > 1 ? 1 : 0;
    for (int unsigned i = 0; i < 4; i++) begin
      hot.push_back(env.contiguous_line(i * sea_tb_cfg::banks));
      store_line(0, hot[i], random_line(), item);
    end
    for (int unsigned i = 0; i < 12; i++) begin
      snooped.push_back(fresh_line(200 + i, other_bank));
      env.model.init_line(snooped[i]);
      store_line(port_of(i), snooped[i], random_line(), item);
    end

    hammering = 1'b1;
    done_count = 0;
    miss_port = env.ports > 1 ? 1 : 0;
    started = longint'(sea_tb_report::cycle);
    hits_before = env.masters[0].completed_reads;
    fork
      begin
        while (hammering) begin
          item = env.load_item({hot[$urandom%hot.size()], 6'($urandom % 2 * 32)});
          env.masters[0].post(item);

          // leave queue room for the misses when they share the port
          env.wait_cycles(env.ports > 1 ? 1 : 3);
        end
      end
      begin
        sea_axi_item misses[$];
        for (int unsigned i = 0; i < 64; i++) begin
          item = env.load_item({fresh_line(i, 0), 6'd0}, 2);
          env.model.init_line(fresh_line(i, 0));
          env.masters[miss_port].post(item);
          misses.push_back(item);
          item = env.load_item({fresh_line(100 + i, other_bank), 6'd0}, 2);
          env.model.init_line(fresh_line(100 + i, other_bank));
          env.masters[port_of(miss_port+1)].post(item);
          misses.push_back(item);
        end
        foreach (misses[i]) begin
          misses[i].wait_done();
        end
        done_count++;
      end
      begin
        foreach (snooped[i]) begin
          env.wait_cycles(40);
          env.host.peer.start(snooped[i], i % 2 ? PEER_STORE : PEER_LOAD);
        end
        done_count++;
      end
    join_none
    wait (done_count == 2);
    hits_during_misses = env.masters[0].completed_reads - hits_before;
    hammering = 1'b0;
    env.wait_ports_idle();
    sea_tb_report::info("test", $sformatf(
                        "misses and snoops done %0d cycles into the hammering",
                        longint'(sea_tb_report::cycle) - started
                        ));
    void'(sea_tb_report::check(
        hits_during_misses >= 64,
        "test",
        $sformatf(
            "only %0d hits completed while the misses were in flight", hits_during_misses)
    ));
    foreach (hot[i]) begin
      touch(hot[i]);
    end
    foreach (snooped[i]) begin
      touch(snooped[i]);
    end
    env.final_readback(touched);
  endtask
endclass

// an atomic or partial store to the next victim while a miss to the same set arrives
class sea_test_dir_rmw_evict extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 300000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
    end
  endfunction

  task round(int unsigned index);
    sea_axi_item item;
    sea_axi_item rmw;
    sea_axi_item miss;
    int unsigned bank;
    int unsigned set;
    logic [LINE_ADDR_W-1:0] target;
    bank = index % sea_tb_cfg::banks;
    set  = 40 + index;

    // fill the set with dirty lines, the target first, then use all but the target
    for (int unsigned i = 0; i < sea_tb_cfg::ways; i++) begin
      env.model.init_line(env.conflict_line(i, bank, set));
      store_line(port_of(i), env.conflict_line(i, bank, set), random_line(), item);
    end
    for (int unsigned i = 1; i < sea_tb_cfg::ways; i++) begin
      load_line(port_of(i), env.conflict_line(i, bank, set), item);
    end
    target = env.conflict_line(0, bank, set);

    case (index % 3)
      0: rmw = env.atomic_item(WOP_FETCH_ADD, {target, 6'd8}, 1'b1, 64'd7);
      1: rmw = env.atomic_item(WOP_SWAP, {target, 6'd20}, 1'b0, 64'h0bad_cafe);
      default: begin
        rmw = env.store_item({target, 6'd2}, random_beat(), 32'h0000_0ff0);
        rmw.size = 3'd4;
      end
    endcase
    env.model.init_line(env.conflict_line(sea_tb_cfg::ways + index, bank, set));
    miss = env.load_item({env.conflict_line(sea_tb_cfg::ways + index, bank, set), 6'd0}, 2);
    env.masters[port_of(index)].post(rmw);
    env.masters[port_of(index+1)].post(miss);
    rmw.wait_done();
    miss.wait_done();
    load_line(port_of(index + 2), target, item);
  endtask

  virtual task body();
    for (int unsigned i = 0; i < 24; i++) begin
      round(i);
    end
    env.final_readback(touched);
  endtask
endclass

// reset with misses outstanding, then an access presented for the first ready cycle
class sea_test_dir_reset_midtraffic extends sea_test_base;
  sea_traffic traffic;
  bit stop;

  function new(sea_tb_env env);
    super.new(env);
    budget = 300000;
  endfunction

  virtual function void configure();
    env.ctrl.check_reset_outputs = 1'b1;
    env.host.home.fixed_latency = 1'b0;
    env.host.home.delay_max = '{120, 20, 120, 20};
    env.host.peer.issue_percent = 10;
  endfunction

  task traffic_loop(int unsigned port);
    while (!stop) begin
      env.masters[port].post(traffic.make_random());
    end
  endtask

  task run_traffic(int unsigned cycles);
    stop = 1'b0;
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        traffic_loop(port);
      join_none
    end
    env.wait_cycles(cycles);
  endtask

  virtual task body();
    sea_axi_item first[$];
    longint reset_cycle;
    int unsigned waited;
    traffic = new(env);
    for (int unsigned i = 0; i < 8; i++) begin
      traffic.lines.push_back(env.contiguous_line(i));
    end
    for (int unsigned i = 0; i < sea_tb_cfg::ways + 4; i++) begin
      traffic.lines.push_back(env.conflict_line(i));
    end
    foreach (traffic.lines[i]) begin
      env.model.init_line(traffic.lines[i]);
      touch(traffic.lines[i]);
    end
    env.host.peer.set_pool(traffic.lines);

    for (int unsigned round = 0; round < 3; round++) begin
      run_traffic(1500);

      // wait for requests on the link, then reset in the middle of them
      waited = 0;
      while (env.host.home.open_tags.size() < 2 && waited < 5000) begin
        @(posedge env.ctrl.clk);
        waited++;
      end
      void'(sea_tb_report::check(
          env.host.home.open_tags.size() >= 2, "test", "no misses outstanding for the reset"
      ));
      stop = 1'b1;
      reset_cycle = longint'(sea_tb_report::cycle);
      env.hold_reset(4);
      env.apb.set_host_window(env.window_base, env.window_limit);

      // one access on every port, waiting for ready
      first.delete();
      for (int unsigned p = 0; p < env.ports; p++) begin
        sea_axi_item item;
        item = p % 2 ? traffic.make_store(1'b0) : traffic.make_load();
        env.masters[p].post(item);
        first.push_back(item);
      end
      foreach (first[i]) begin
        first[i].wait_done();
      end
      void'(sea_tb_report::check(
          env.watch.link_reset_ack_cycle > reset_cycle, "test", "no LinkResetAck after the reset"
      ));
      foreach (first[i]) begin
        void'(sea_tb_report::check(
            first[i].present_cycle >= 0 && first[i].present_cycle <= env.watch.link_reset_ack_cycle,
            "test",
            $sformatf(
                "port %0d presented its first access only at cycle %0d, LinkResetAck at %0d",
                i,
                first[i].present_cycle,
                env.watch.link_reset_ack_cycle)
        ));
        void'(sea_tb_report::check(
            first[i].issue_cycle > env.watch.link_reset_ack_cycle &&
                                   first[i].issue_cycle <= env.watch.link_reset_ack_cycle + 2,
            "test",
            $sformatf(
                "port %0d accepted its first access (%s, valid from cycle %0d) at cycle %0d, LinkResetAck at %0d",
                i,
                first[i].describe(),
                first[i].present_cycle,
                first[i].issue_cycle,
                env.watch.link_reset_ack_cycle)
        ));
      end
    end
    run_traffic(1500);
    stop = 1'b1;
    env.wait_ports_idle();
    env.final_readback(touched);
  endtask
endclass

// a read accepted after a write to the same line, while the write's data is still arriving
class sea_test_dir_port_order extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 100000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
  endfunction

  virtual task body();
    int unsigned overlapped;
    overlapped = 0;
    for (int unsigned round = 0; round < 8 * env.ports; round++) begin
      sea_axi_item store;
      sea_axi_item load;
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      int unsigned port;
      port = port_of(round);
      line = fresh_line(500 + round, round % sea_tb_cfg::banks);
      env.model.init_line(line);

      // the line is present first in odd rounds
      if (round % 2) begin
        load_line(port, line, item);
      end
      touch(line);
      env.masters[port].w_gap_pct = 90;
      store = env.store_item({line, 6'(round % 2 * 32)}, random_beat());
      env.masters[port].post(store);
      wait (store.issue_cycle >= 0);
      load = env.load_item({line, 6'(round % 2 * 32)});
      env.masters[port].post(load);
      store.wait_done();
      load.wait_done();
      env.masters[port].w_gap_pct = 20;
      if (load.issue_cycle < store.accept_cycle) begin
        overlapped++;
      end
      void'(sea_tb_report::check(
          load.rdata[0] == store.wdata[0],
          "test",
          $sformatf(
              "port %0d line 0x%0h: a read accepted at %0d after the write's address at %0d (data complete at %0d) missed the write",
              port,
              line,
              load.issue_cycle,
              store.issue_cycle,
              store.accept_cycle)
      ));
    end
    void'(sea_tb_report::check(
        overlapped >= 4,
        "test",
        $sformatf(
            "only %0d reads were accepted before their write's data", overlapped)
    ));
    env.final_readback(touched);
  endtask
endclass
