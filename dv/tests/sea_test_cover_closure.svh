// A snoop that parks in a fill entry after the entry has offered its install and handed the
// fill engine to the next ready entry. Each round misses on two lines of one bank, A with
// three waiters and B with one, so B is ready as A finishes its list, and keeps the bank's data
// array busy with hits so that A's install waits. The home snoops A a swept number of cycles
// after A's grant. The snoop must be answered from A's final state, A must be gone afterwards
// unless a waiter that the snoop overtook fetched it again, and no writeback of A may leave.
class sea_test_dir_snoop_install_cancel extends sea_test_base;
  localparam int unsigned OFFSETS = 16;
  localparam int FIRST_OFFSET = -3;
  localparam int unsigned ROUNDS = 2 * OFFSETS;
  localparam int unsigned WARM_LINES = 8;

  sea_home_faults faults;
  logic [LINE_ADDR_W-1:0] warm[$];
  bit traffic_running;
  bit traffic_active;
  sea_axi_item traffic_items[$];
  int unsigned parked_after_grant;

  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
    faults = env.host.attach_faults();
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
    env.host.home.snoop_race_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 160;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
      env.masters[p].rready_pct = 100;
      env.masters[p].bready_pct = 100;
    end
  endfunction

  function logic [LINE_ADDR_W-1:0] region_line(int unsigned index, int unsigned bank);
    return env.pool_base[AXI_ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(48'h38_0000) +
        LINE_ADDR_W'(index * sea_tb_cfg::banks + bank);
  endfunction

  function int request_of(logic [LINE_ADDR_W-1:0] line, longint since);
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since &&
          env.watch.requests[i].op inside {DREQ_RD_SHARED, DREQ_RD_OWN}) begin
        return i;
      end
    end
    return -1;
  endfunction

  function bit written_back(logic [LINE_ADDR_W-1:0] line, longint since);
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since &&
          env.watch.requests[i].op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // hits to the warm lines, one a cycle over the ports, every other one a partial store whose
  // read-modify-write keeps the write queue busy
  task bank_traffic();
    int unsigned count;
    count = 0;
    traffic_active = 1'b1;
    while (traffic_running) begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      line = warm[count%WARM_LINES];
      if (count % 2 == 0) begin
        item = env.store_item({line, 6'(count / 2 % 2 * 32)}, random_beat(), 32'h0000_0070);
      end else begin
        item = env.load_item({line, 6'(count / 2 % 2 * 32)}, 1);
      end
      env.masters[port_of(count)].post(item);
      traffic_items.push_back(item);
      count++;
      env.wait_cycles(1);
    end
    traffic_active = 1'b0;
  endtask

  task round(int unsigned index);
    logic [LINE_ADDR_W-1:0] line_a;
    logic [LINE_ADDR_W-1:0] line_b;
    sea_axi_item items[$];
    sea_axi_item item;
    sea_axi_item reload;
    bit store_first;
    bit after_grant;
    bit refetched;
    bit store_taken;
    bit gone;
    int offset;
    int request_a;
    int snoop_index;
    longint since;
    longint snoop_at;
    string name;
    line_a = region_line(2 * index + 16, 0);
    line_b = region_line(2 * index + 17, 0);
    store_first = index >= OFFSETS;
    offset = FIRST_OFFSET + int'(index % OFFSETS);
    name = $sformatf("round %0d (offset %0d, %s)", index, offset, store_first ? "store" : "loads");
    env.model.init_line(line_a);
    env.model.init_line(line_b);
    touch(line_a);
    touch(line_b);
    since = longint'(sea_tb_report::cycle);

    // three waiters on A, the first a store in the second half of the rounds, then B's load
    if (store_first) begin
      item = env.store_item({line_a, 6'd0}, random_beat());
    end else begin
      item = env.load_item({line_a, 6'd0}, 2);
    end
    env.masters[port_of(0)].post(item);
    items.push_back(item);
    for (int unsigned k = 1; k < 3; k++) begin
      item = env.load_item({line_a, 6'(k * 32 % 64)}, 1);
      env.masters[port_of(k)].post(item);
      items.push_back(item);
    end
    item = env.load_item({line_b, 6'd0}, 2);
    env.masters[port_of(3)].post(item);
    items.push_back(item);

    request_a = -1;
    repeat (2000) begin
      request_a = request_of(line_a, since);
      if (request_a >= 0) begin
        break;
      end
      env.wait_cycles(1);
    end
    if (request_a < 0) begin
      sea_tb_report::error("dir_snoop_install_cancel", $sformatf("%s: no request for A", name));
      return;
    end

    // hits from a few cycles before A's grant until the snoop is answered
    snoop_at = env.watch.requests[request_a].cycle + longint'(env.host.home.latency) +
        longint'(offset);
    while (longint'(sea_tb_report::cycle) < snoop_at - 8) begin
      env.wait_cycles(1);
    end
    traffic_running = 1'b1;
    fork
      bank_traffic();
    join_none
    while (longint'(sea_tb_report::cycle) < snoop_at) begin
      env.wait_cycles(1);
    end
    since = longint'(sea_tb_report::cycle);
    void'(sea_tb_report::check(
        faults.stray_snoop(line_a, SNP_INV), "dir_snoop_install_cancel", "no snoop id free"
    ));
    sea_test_steps::wait_snoop(env, line_a, since, 2000, snoop_index);
    traffic_running = 1'b0;
    while (traffic_active) begin
      env.wait_cycles(1);
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end
    if (snoop_index < 0) begin
      sea_tb_report::error("dir_snoop_install_cancel", $sformatf("%s: snoop not answered", name));
      return;
    end

    // A snoop that left the home after the grant takes A in its final state, with the store's
    // data or clean without, and the next load misses and reads what the snoop left at the
    // home. One that left before the grant is ordered first, finds nothing, and A stays. With
    // several ports a load can reach the bank before the store, and the snoop then takes A
    // clean and the store misses again
    env.quiesce();
    after_grant = env.watch.snoops[snoop_index].grant_pending ||
        env.watch.snoops[snoop_index].arrival > env.watch.requests[request_a].answered;
    refetched = env.watch.count_requests(line_a, env.watch.snoops[snoop_index].answered) != 0;
    store_taken = after_grant && store_first && !refetched;
    sea_tb_report::info("dir_snoop_install_cancel", $sformatf(
                        "%s: snoop arrived %0d cycles after the grant, GrantPending %0d, %s",
                        name,
                        env.watch.snoops[snoop_index].arrival -
                            env.watch.requests[request_a].answered,
                        env.watch.snoops[snoop_index].grant_pending,
                        env.watch.snoops[snoop_index].answer.name()));
    void'(sea_tb_report::check(
        (env.watch.snoops[snoop_index].answer == SRSP_I && !store_taken) ||
            (env.watch.snoops[snoop_index].answer == SRSP_I_FWD_M && after_grant && store_first),
        "dir_snoop_install_cancel",
        $sformatf(
            "%s: SnpInv answered %s", name, env.watch.snoops[snoop_index].answer.name())
    ));
    if (after_grant) begin
      parked_after_grant++;
    end

    // waiters of A that the snoop overtook miss again and may bring A back
    gone = after_grant && !refetched;
    since = longint'(sea_tb_report::cycle);
    load_line(port_of(index), line_a, reload);
    void'(sea_tb_report::check(
        env.watch.count_requests(line_a, since) == int'(gone),
        "dir_snoop_install_cancel",
        $sformatf(
            "%s: A %s after the SnpInv", name, gone ? "hit" : "missed")
    ));
    void'(sea_tb_report::check(
        !written_back(line_a, env.watch.requests[request_a].cycle),
        "dir_snoop_install_cancel",
        $sformatf(
            "%s: A written back after its snoop", name)
    ));
  endtask

  virtual task body();
    sea_axi_item item;
    for (int unsigned i = 0; i < WARM_LINES; i++) begin
      warm.push_back(region_line(i, 0));
      env.model.init_line(warm[i]);
      touch(warm[i]);
      load_line(port_of(i), warm[i], item);
    end
    for (int unsigned index = 0; index < ROUNDS; index++) begin
      round(index);
    end
    foreach (traffic_items[i]) begin
      traffic_items[i].wait_done();
    end
    sea_tb_report::info("dir_snoop_install_cancel", $sformatf(
                        "%0d of %0d snoops arrived after the grant of their line",
                        parked_after_grant, ROUNDS));
    void'(sea_tb_report::check(
        parked_after_grant >= OFFSETS,
        "dir_snoop_install_cancel",
        $sformatf(
            "only %0d snoops arrived after their grant", parked_after_grant)
    ));
    env.final_readback(touched);
  endtask
endclass

// A snoop in S2 while the op ahead of it takes over the victim entry the snoop matched. Each
// round evicts a dirty line D0, then seven more dirty lines of the bank, so all eight victim
// entries wait for their WbAck, and a load of D0 joins D0's entry. The home acknowledges D0's
// writeback first. The load re-enters, misses, evicts a dirty line and, with no victim entry
// free, reuses D0's entry for it. The home snoops D0 a swept number of cycles after its WbAck.
// Every snoop is answered within the bound and the load returns the value D0 was written with.
class sea_test_dir_snoop_victim_reuse extends sea_test_base;
  localparam int unsigned ROUNDS = 16;
  localparam int FIRST_OFFSET = -4;
  localparam int unsigned WRITEBACK_HOLD = 320;
  localparam int unsigned SETS_PER_ROUND = VICTIMS_PER_BANK;
  localparam int unsigned FIRST_SET = 96;
  // the other evictions leave this many cycles after D0's, so D0's WbAck comes first
  localparam int unsigned LEAD = 24;

  sea_home_faults faults;
  int unsigned forwarded;
  int unsigned answered_empty;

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
    env.host.home.latency = 160;
    env.host.home.writeback_delay = WRITEBACK_HOLD;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
      env.masters[p].rready_pct = 100;
      env.masters[p].bready_pct = 100;
    end
  endfunction

  function int dirty_evict(int unsigned set, longint since);
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].cycle >= since && env.watch.requests[i].op == DREQ_DIRTY_EVICT &&
          int'(env.watch.requests[i].line / sea_tb_cfg::banks % sea_tb_cfg::sets()) == set) begin
        return i;
      end
    end
    return -1;
  endfunction

  function bit reused(watch_request_t first);
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].op == DREQ_DIRTY_EVICT && env.watch.requests[i].tag == first.tag &&
          first.answered >= 0 && env.watch.requests[i].cycle > first.answered) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task store(int unsigned port, logic [LINE_ADDR_W-1:0] line, ref sea_axi_item items[$]);
    sea_axi_item item;
    env.model.init_line(line);
    touch(line);
    item = env.store_item({line, 6'd0}, random_beat());
    env.masters[port_of(port)].post(item);
    items.push_back(item);
  endtask

  task round(int unsigned index);
    sea_axi_item items[$];
    sea_axi_item load;
    logic [LINE_ADDR_W-1:0] evicted;
    int unsigned first_set;
    int evict_index;
    int snoop_index;
    int offset;
    longint since;
    longint snoop_at;
    string name;
    first_set = FIRST_SET + index * SETS_PER_ROUND;
    offset = FIRST_OFFSET + int'(index);
    name = $sformatf("round %0d (offset %0d)", index, offset);

    // every way of the round's sets dirty
    for (int unsigned s = 0; s < SETS_PER_ROUND; s++) begin
      for (int unsigned w = 0; w < sea_tb_cfg::ways; w++) begin
        store(w, env.conflict_line(w + 40 * index, 0, first_set + s), items);
      end
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end
    items.delete();

    // D0 leaves first, the other sets' dirty lines a little later
    since = longint'(sea_tb_report::cycle);
    store(0, env.conflict_line(sea_tb_cfg::ways + 40 * index, 0, first_set), items);
    evict_index = -1;
    repeat (2000) begin
      evict_index = dirty_evict(first_set, since);
      if (evict_index >= 0) begin
        break;
      end
      env.wait_cycles(1);
    end
    if (evict_index < 0) begin
      sea_tb_report::error("dir_snoop_victim_reuse", $sformatf("%s: no DirtyEvict", name));
      return;
    end
    evicted = env.watch.requests[evict_index].line;
    env.wait_cycles(LEAD);
    for (int unsigned s = 1; s < SETS_PER_ROUND; s++) begin
      store(s, env.conflict_line(sea_tb_cfg::ways + 40 * index, 0, first_set + s), items);
    end
    env.wait_cycles(16);
    load = env.load_item({evicted, 6'd0}, 2);
    env.masters[port_of(index)].post(load);

    // the snoop leaves the round's offset after D0's WbAck
    snoop_at = env.watch.requests[evict_index].cycle + longint'(WRITEBACK_HOLD) + longint'(offset);
    while (longint'(sea_tb_report::cycle) < snoop_at) begin
      env.wait_cycles(1);
    end
    since = longint'(sea_tb_report::cycle);
    void'(sea_tb_report::check(
        faults.stray_snoop(evicted, SNP_INV), "dir_snoop_victim_reuse", "no snoop id free"
    ));
    sea_test_steps::wait_snoop(env, evicted, since, 2000, snoop_index);
    if (snoop_index < 0) begin
      sea_tb_report::error("dir_snoop_victim_reuse", $sformatf("%s: snoop not answered", name));
    end else if (env.watch.snoops[snoop_index].answer == SRSP_I_FWD_M) begin
      forwarded++;
    end else begin
      void'(sea_tb_report::check(
          env.watch.snoops[snoop_index].answer == SRSP_I,
          "dir_snoop_victim_reuse",
          $sformatf(
              "%s: SnpInv answered %s", name, env.watch.snoops[snoop_index].answer.name())
      ));
      answered_empty++;
    end
    load.wait_done();
    foreach (items[i]) begin
      items[i].wait_done();
    end
    env.quiesce();

    // the load's own eviction leaves under D0's victim tag, because it took D0's entry
    void'(sea_tb_report::check(
        reused(env.watch.requests[evict_index]),
        "dir_snoop_victim_reuse",
        $sformatf(
            "%s: no DirtyEvict under D0's victim tag after its WbAck", name)
    ));
    if (snoop_index >= 0) begin
      sea_tb_report::info("dir_snoop_victim_reuse", $sformatf(
                          "%s: snoop arrived %0d cycles after D0's WbAck, %s", name,
                          env.watch.snoops[snoop_index].arrival -
                              env.watch.requests[evict_index].answered,
                          env.watch.snoops[snoop_index].answer.name()));
    end
  endtask

  virtual task body();
    for (int unsigned index = 0; index < ROUNDS; index++) begin
      round(index);
    end
    sea_tb_report::info("dir_snoop_victim_reuse", $sformatf(
                        "%0d snoops took the victim's data, %0d found the line gone", forwarded,
                        answered_empty));
    void'(sea_tb_report::check(
        forwarded != 0 && answered_empty != 0,
        "dir_snoop_victim_reuse",
        "the sweep did not reach both sides of the WbAck"
    ));
    env.final_readback(touched);
  endtask
endclass
