// flips whose line operation meets a draining fill or victim entry while the flip's mark holds
// the bank's MSHRs
virtual class sea_test_flip_drain_base extends sea_test_holes_base;
  // cycles past the bound after which a flip or an access counts as hung
  localparam int unsigned WATCHDOG = 6000;

  sea_axi_item held[$];

  function new(sea_tb_env env, string test_name);
    super.new(env, test_name);
    budget = 600000;
  endfunction

  // T_flip of the interface specification (Bounds) with the model's latencies; the home
  // acknowledges writebacks faster than device memory, so L_held is L_w
  function longint unsigned flip_bound();
    return spec_flip_bound(LATENCY, LATENCY, LATENCY);
  endfunction

  function int unsigned bank_mshrs();
    return sea_tb_cfg::mshrs / sea_tb_cfg::banks;
  endfunction

  // lines of the page in the bank of a given line, that line and the lines given excluded
  function void page_lines_in_bank(int unsigned page, logic [LINE_ADDR_W-1:0] line,
                                   int unsigned count, output logic [LINE_ADDR_W-1:0] lines[$]);
    lines.delete();
    for (int unsigned index = 0; index < 64 && lines.size() < count; index++) begin
      if (device_line(page, index) != line &&
          env.bank_of(device_line(page, index)) == env.bank_of(line)) begin
        lines.push_back(device_line(page, index));
      end
    end
  endfunction

  // engine loads to the lines, posted without waiting
  task post_loads(logic [LINE_ADDR_W-1:0] lines[$]);
    foreach (lines[i]) begin
      sea_axi_item item;
      item = env.load_item({lines[i], 6'd0}, 2);
      env.masters[0].post(item);
      held.push_back(item);
      touch(lines[i]);
    end
  endtask

  function int unsigned outstanding(sea_axi_item items[$]);
    int unsigned count;
    count = 0;
    foreach (items[i]) begin
      if (!items[i].done) begin
        count++;
      end
    end
    return count;
  endfunction

  // FLIP_STATUS.DONE polled every 8 cycles; returns the cycle it was first seen, or -1
  task wait_done_within(int unsigned cycles, output longint done_cycle);
    logic [31:0] status;
    bit slverr;
    done_cycle = -1;
    for (int unsigned waited = 0; waited < cycles; waited += 8) begin
      env.apb.read(REG_FLIP_STATUS, status, slverr);
      if (status[1]) begin
        done_cycle = longint'(sea_tb_report::cycle);
        void'(sea_tb_report::check(!status[2], test_name, $sformatf(
                                   "FLIP_STATUS 0x%0h: the flip ended with ERROR", status)));
        env.apb.write(REG_FLIP_STATUS, 32'h6, slverr);
        return;
      end
      env.wait_cycles(8);
    end
  endtask

  task wait_items(sea_axi_item items[$], int unsigned cycles, string what, output bit ended);
    ended = 1'b0;
    repeat (cycles) begin
      if (outstanding(items) == 0) begin
        ended = 1'b1;
        return;
      end
      env.wait_cycles(1);
    end
    sea_tb_report::error(test_name, $sformatf(
                         "%0d of %0d %s outstanding after %0d cycles", outstanding(items),
                         items.size(), what, cycles));
  endtask

  // the flip must end within its bound of the cycle the last wait it names ended; past the
  // bound the test waits up to the watchdog, and a flip that has not ended then is a hang
  task check_flip_end(longint counted_from, longint unsigned bound, string what,
                      output longint done_cycle);
    longint elapsed;
    elapsed = longint'(sea_tb_report::cycle) - counted_from;
    wait_done_within(int'(longint'(bound) - (elapsed > 0 ? elapsed : 0)) + WATCHDOG, done_cycle);
    if (done_cycle < 0) begin
      sea_tb_report::error(test_name, $sformatf(
                           "%s: FLIP_STATUS.DONE not set %0d cycles after cycle %0d (bound %0d), %0d of %0d held loads outstanding, %0d device memory writes unanswered",
                           what, longint'(sea_tb_report::cycle) - counted_from, counted_from,
                           bound, outstanding(held), held.size(), devmem.writes.size()));
      return;
    end
    void'(sea_tb_report::check(
        done_cycle - counted_from <= longint'(bound),
        test_name,
        $sformatf(
            "%s: flip done %0d cycles after cycle %0d, bound %0d",
            what,
            done_cycle - counted_from,
            counted_from,
            bound)
    ));
    figure($sformatf("%s_flip_cycles", what), real'(done_cycle - counted_from), "cycles");
  endtask
endclass

// Victim form of the flip operation on a wait list (design review, RR-01). Line X of a
// device-bias page is dirty and evicted, and its victim entry waits for the device memory
// write response, which the model holds. A load to X waits on the entry. A software flip of the
// page to host bias marks it, and its clean-invalidate of X joins the entry's list behind the
// load. Engine loads to other lines of the page in X's bank then take every MSHR of the bank
// and are held by the mark. Releasing the write response drains the entry: the load needs an
// MSHR and none will free before the flip ends. Each round posts the held loads a different
// number of cycles after the FLIP_CMD write. The flush cannot end before the release, so every
// round reaches the case at the smallest corner. At the larger corners a page has fewer lines
// in a bank than the bank has MSHRs, and the rounds check the flip and the data only.
class sea_test_dir_flip_drain_victim extends sea_test_flip_drain_base;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned POST_DELAY[ROUNDS] = '{120, 200, 320, 480};
  localparam int unsigned HOLD_AFTER = 300;

  function new(sea_tb_env env);
    super.new(env, "dir_flip_drain_victim");
    initial_bias = 8'b0000_1111;
  endfunction

  virtual task body();
    sea_axi_item item;
    sea_axi_item load;
    sea_axi_item waiters[$];
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_ADDR_W-1:0] others[$];
    devmem_line_t offset_line;
    longint started;
    longint released;
    longint done_cycle;
    int unsigned reached;
    bit ended;
    open_device_window();
    reached = 0;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      held.delete();
      line = device_line(round, 5 + round);
      offset_line = devmem_line_t'(device.offset_of(line) >> 6);

      // X dirty under device bias, evicted, its write response held
      store_line(0, line, random_line(), item);
      devmem.write_hold[offset_line] = 1'b1;
      evict(0, line);
      for (int unsigned waited = 0; waited < 2000 && !devmem.write_waiting(offset_line);
           waited++) begin
        env.wait_cycles(1);
      end
      if (!devmem.write_waiting(offset_line)) begin
        sea_tb_report::error(test_name, $sformatf(
                             "round %0d: no victim write of line 0x%0h on the master", round, line));
        devmem.release_writes(offset_line);
        return;
      end

      // a load waits on the victim entry, then the flip and the held loads
      load = env.load_item({line, 6'd0}, 2);
      env.masters[0].post(load);
      env.wait_cycles(20);
      flip(round, 1'b0, started);
      env.wait_cycles(POST_DELAY[round]);
      page_lines_in_bank(round, line, bank_mshrs(), others);
      post_loads(others);
      env.wait_cycles(HOLD_AFTER);

      // the held loads and the load of X must still wait, or the case was not built
      if (outstanding(held) == others.size() && others.size() >= bank_mshrs() && !load.done) begin
        reached++;
      end
      sea_tb_report::info(test_name, $sformatf(
                          "round %0d: %0d of %0d held loads outstanding, load of X %s, %0d MSHRs a bank",
                          round, outstanding(held), others.size(),
                          load.done ? "done" : "waiting", bank_mshrs()));

      // the victim entry drains; the flip must end within T_flip of the release
      released = longint'(sea_tb_report::cycle);
      devmem.release_writes(offset_line);
      check_flip_end(released, flip_bound(), $sformatf("victim_round%0d", round), done_cycle);
      if (done_cycle < 0) begin
        return;
      end
      waiters = held;
      waiters.push_back(load);
      wait_items(waiters, WATCHDOG, "loads after the flip", ended);
      if (!ended) begin
        return;
      end
      void'(sea_tb_report::check(
          !table_bit(round), test_name, $sformatf("round %0d: table still shows device bias", round)
      ));
      foreach (waiters[i]) begin
        void'(sea_tb_report::check(
            waiters[i].rresp[0] == RESP_OKAY, test_name, $sformatf(
            "round %0d: %s answered %0d", round, waiters[i].describe(), waiters[i].rresp[0])));
      end
    end
    sea_tb_report::info(test_name, $sformatf(
                        "%0d of %0d rounds held every MSHR of the bank at the release", reached,
                        ROUNDS));
    if (bank_mshrs() <= 63 / sea_tb_cfg::banks) begin
      void'(sea_tb_report::check(
          reached != 0, test_name, "no round held every MSHR of the bank at the release"
      ));
    end
    finish();
  endtask
endclass

// Upgrade form of RR-01. A load to line Y of a host-bias page is granted S late, with a store
// to Y waiting behind it on the fill entry. A software flip of the page to device bias marks
// it, and its clean-invalidate of Y waits for that fill behind the store. Engine loads to other
// lines of the page in Y's bank hold every other MSHR under the mark, and each round adds up to
// two more that wait for an MSHR. The grant then arrives, the store needs an Upgrade, and no
// MSHR frees before the flip ends. The home answers late so that the flip's start and the held
// loads come between the request and its grant; each round posts the held loads a different
// number of cycles after the FLIP_CMD write. BiasAcquire to BiasGrant is the home's time, which
// the bound adds. With no extra load the store takes the MSHR that its fill frees and the flush
// passes its held Upgrade, so only the rounds with an extra load reach the case.
class sea_test_dir_flip_drain_upgrade extends sea_test_flip_drain_base;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned GRANT_LATENCY = 1200;
  localparam int unsigned POST_DELAY[ROUNDS] = '{150, 300, 450, 600};
  localparam int unsigned EXTRA[ROUNDS] = '{0, 1, 2, 1};

  function new(sea_tb_env env);
    super.new(env, "dir_flip_drain_upgrade");
    initial_bias = 8'b0000_0000;
  endfunction

  virtual function void configure();
    super.configure();
    env.host.home.grant_e_percent = 0;
    env.host.home.own_grant_e_percent = 0;
  endfunction

  // the wait for BiasGrant while the flip runs, at most the home's latency and its recalls
  function longint unsigned acquire_bound();
    return longint'(GRANT_LATENCY) + 2000;
  endfunction

  // cycles from the round's BiasAcquire to its BiasGrant, 0 if none was seen
  function longint acquire_time(longint since, logic [LINE_ADDR_W-1:0] page_line);
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].op == DREQ_BIAS_ACQ && env.watch.requests[i].cycle >= since &&
          env.watch.requests[i].line == page_line && env.watch.requests[i].answered >= 0) begin
        return env.watch.requests[i].answered - env.watch.requests[i].cycle;
      end
    end
    return 0;
  endfunction

  function bit request_sent(longint since, logic [LINE_ADDR_W-1:0] line);
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since &&
          env.watch.requests[i].op == DREQ_RD_SHARED) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // cycle of the grant of the round's first request for the line, -1 before it
  function longint grant_cycle(longint since, logic [LINE_ADDR_W-1:0] line);
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since &&
          env.watch.requests[i].op == DREQ_RD_SHARED) begin
        return env.watch.requests[i].answered;
      end
    end
    return -1;
  endfunction

  virtual task body();
    sea_axi_item load;
    sea_axi_item store;
    sea_axi_item waiters[$];
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_ADDR_W-1:0] others[$];
    longint round_start;
    longint started;
    longint granted;
    longint counted_from;
    longint done_cycle;
    int unsigned page;
    int unsigned reached;
    bit ended;
    open_device_window();
    env.host.home.latency = GRANT_LATENCY;
    reached = 0;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      held.delete();
      page = 4 + round;
      line = device_line(page, 9 + round);
      round_start = longint'(sea_tb_report::cycle);

      // the load is granted S late, the store waits behind it
      load = env.load_item({line, 6'd0}, 2);
      env.masters[0].post(load);
      touch(line);
      for (int unsigned waited = 0; waited < 1000 && !request_sent(round_start, line); waited++) begin
        env.wait_cycles(1);
      end
      if (!request_sent(round_start, line)) begin
        sea_tb_report::error(test_name, $sformatf("round %0d: no ReadShared for line 0x%0h",
                                                  round, line));
        return;
      end

      // the store joins the fill entry once its ReadShared has left, so it cannot merge into it
      store = env.store_item({line, 6'd0}, random_beat());
      env.masters[0].post(store);
      env.wait_cycles(10);
      flip(page, 1'b1, started);
      env.wait_cycles(POST_DELAY[round]);
      page_lines_in_bank(page, line, bank_mshrs() - 1 + EXTRA[round], others);
      post_loads(others);

      // the grant arrives with every other MSHR held
      for (int unsigned waited = 0; waited < GRANT_LATENCY + 2000; waited++) begin
        if (grant_cycle(round_start, line) >= 0) begin
          break;
        end
        env.wait_cycles(1);
      end
      granted = grant_cycle(round_start, line);
      if (granted < 0) begin
        sea_tb_report::error(test_name, $sformatf("round %0d: no grant for line 0x%0h", round,
                                                  line));
        return;
      end
      if (outstanding(held) == others.size() && others.size() >= bank_mshrs() && !store.done) begin
        reached++;
      end
      sea_tb_report::info(test_name, $sformatf(
                          "round %0d: grant at %0d, flip at %0d, %0d of %0d held loads outstanding, store %s, %0d MSHRs a bank",
                          round, granted, started, outstanding(held), others.size(),
                          store.done ? "done" : "waiting", bank_mshrs()));

      // the flush waited for the fill, so the bound counts from the grant, and the home's
      // acquisition time is added once it is known
      counted_from = granted > started ? granted : started;
      check_flip_end(counted_from, flip_bound() + acquire_bound(), $sformatf("upgrade_round%0d",
                                                                                 round), done_cycle);
      if (done_cycle < 0) begin
        return;
      end
      void'(sea_tb_report::check(
          done_cycle - counted_from <= longint'(flip_bound()) + acquire_time(
              started, device_line(page, 0)),
          test_name,
          $sformatf(
              "round %0d: flip done %0d cycles after cycle %0d, bound %0d plus %0d from BiasAcquire to BiasGrant",
              round,
              done_cycle - counted_from,
              counted_from,
              flip_bound(),
              acquire_time(
                  started, device_line(page, 0)
              ))
      ));
      waiters = held;
      waiters.push_back(load);
      waiters.push_back(store);
      wait_items(waiters, WATCHDOG, "accesses after the flip", ended);
      if (!ended) begin
        return;
      end
      void'(sea_tb_report::check(
          table_bit(page), test_name, $sformatf("round %0d: table still shows host bias", round)
      ));
      void'(sea_tb_report::check(
          store.bresp == RESP_OKAY && load.rresp[0] == RESP_OKAY,
          test_name,
          $sformatf(
              "round %0d: load RRESP %0d, store BRESP %0d", round, load.rresp[0], store.bresp)
      ));
    end
    sea_tb_report::info(test_name, $sformatf(
                        "%0d of %0d rounds had more held loads than free MSHRs at the grant",
                        reached, ROUNDS));
    if (bank_mshrs() <= 63 / sea_tb_cfg::banks) begin
      void'(sea_tb_report::check(
          reached != 0, test_name, "no round had more held loads than free MSHRs at the grant"
      ));
    end
    env.host.home.latency = 160;
    finish();
  endtask
endclass
