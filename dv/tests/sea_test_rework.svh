// home rule 8: a device request that meets the home's unanswered GrantPending snoop to its line
// gets Retry; the snoop is slowed on its channel while the line is evicted silently and missed
// again, if possible by the mshr and gen that the snoop names
class sea_test_dir_grant_pending_retry extends sea_test_base;
  int unsigned rounds = 4;
  int unsigned named_rounds;
  int unsigned retried_rounds;

  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    env.host.peer.issue_percent = 0;
    home.grant_e_percent = 100;
    home.fixed_latency = 1'b1;
    home.latency = 60;
    home.grant_pending_at_issue = 1'b1;
  endfunction

  // the last request of a line at or after a cycle
  function int last_request(logic [LINE_ADDR_W-1:0] line, longint since);
    int found;
    found = -1;
    foreach (env.watch.requests[r]) begin
      if (env.watch.requests[r].line == line && env.watch.requests[r].cycle >= since &&
          env.watch.requests[r].op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE}) begin
        found = r;
      end
    end
    return found;
  endfunction

  // mshr requests of one bank since a cycle, oldest first
  function void bank_requests(int unsigned bank, longint since, ref link_tag_t tags[$]);
    tags.delete();
    foreach (env.watch.requests[r]) begin
      if (env.watch.requests[r].cycle >= since && !env.watch.requests[r].tag.victim &&
          env.watch.requests[r].tag.bank == BANK_IDX_W'(bank) &&
          env.watch.requests[r].op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE}) begin
        tags.push_back(env.watch.requests[r].tag);
      end
    end
  endfunction

  task round(int unsigned index);
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    link_tag_t named;
    link_tag_t tags[$];
    int unsigned bank;
    int unsigned set;
    int unsigned per_bank;
    int unsigned fillers;
    int first;
    int request;
    int retry;
    int reissue;
    int snoop;
    longint since;
    longint granted;
    bit aligned;
    bank = index % sea_tb_cfg::banks;
    set = 8 + index;
    per_bank = sea_tb_cfg::mshrs / sea_tb_cfg::banks;
    line = env.conflict_line(0, bank, set);
    env.model.init_line(line);
    granted = longint'(sea_tb_report::cycle);
    load_line(port_of(index), line, item);
    first = last_request(line, granted);
    if (!sea_tb_report::check(
            first >= 0, "test", $sformatf("no request for line 0x%0h", line)
        )) begin
      return;
    end
    named = env.watch.requests[first].tag;

    // the snoop is generated now, naming the grant, and waits on the channel
    env.host.home.snoop_hold = 1'b1;
    since = longint'(sea_tb_report::cycle);
    env.host.peer.start(line, PEER_STORE);

    // silent eviction by clean fills of the set
    for (int unsigned i = 0; i <= sea_tb_cfg::ways; i++) begin
      env.model.init_line(env.conflict_line(i + 1, bank, set));
      load_line(port_of(i), env.conflict_line(i + 1, bank, set), item);
    end

    // fills elsewhere in the bank until the next allocation of the named mshr carries its gen;
    // the next index is guessed from the last two serial allocations
    fillers = 0;
    aligned = 1'b0;
    while (!aligned && fillers < 4 * per_bank + 8) begin
      int unsigned last_gen;
      int unsigned guess;
      bank_requests(bank, granted, tags);
      last_gen = named.gen;
      foreach (tags[t]) begin
        if (tags[t].index == named.index && tags[t] != named) begin
          last_gen = tags[t].gen;
        end
      end
      guess = tags.size() == 0 ? 0 : tags[tags.size()-1].index;
      if (tags.size() >= 2 && tags[tags.size()-1].index != tags[tags.size()-2].index) begin
        guess = (guess + 1) % per_bank;
      end
      aligned = guess == named.index && MSHR_GEN_W'(last_gen + 1) == named.gen;
      if (!aligned) begin
        env.model.init_line(fresh_line(600 + index * 256 + fillers, bank));
        load_line(port_of(fillers), fresh_line(600 + index * 256 + fillers, bank), item);
        fillers++;
      end
    end

    // miss again; the snoop is let go once the request is on the link
    since = longint'(sea_tb_report::cycle);
    item  = env.load_item({line, 6'd0}, 2);
    env.masters[port_of(index)].post(item);
    request = -1;
    repeat (2000) begin
      request = last_request(line, since);
      if (request >= 0) begin
        break;
      end
      @(posedge env.ctrl.clk);
    end
    env.wait_cycles(8);
    env.host.home.snoop_hold = 1'b0;
    item.wait_done();
    touch(line);
    env.wait_cycles(100);
    if (!sea_tb_report::check(
            request >= 0, "test", $sformatf("line 0x%0h missed again without a request", line)
        )) begin
      return;
    end
    request = -1;
    foreach (env.watch.requests[r]) begin
      if (request < 0 && env.watch.requests[r].line == line && env.watch.requests[r].cycle >= since &&
          env.watch.requests[r].op == DREQ_RD_SHARED) begin
        request = r;
      end
    end
    snoop = -1;
    foreach (env.watch.snoops[s]) begin
      if (snoop < 0 && env.watch.snoops[s].line == line && env.watch.snoops[s].arrival >= since) begin
        snoop = s;
      end
    end
    if (!sea_tb_report::check(
            snoop >= 0, "test", $sformatf("no snoop for line 0x%0h", line)
        ) || !sea_tb_report::check(
            env.watch.snoops[snoop].grant_pending && env.watch.snoops[snoop].grant_tag == named,
            "test",
            $sformatf(
                "snoop to line 0x%0h does not name grant %s", line, tag_name(named))
        )) begin
      return;
    end

    // the request gets Retry and goes again with its tag (requests and grants)
    retry   = -1;
    reissue = -1;
    foreach (env.watch.requests[r]) begin
      if (env.watch.requests[r].line == line && env.watch.requests[r].cycle >= since &&
          env.watch.requests[r].tag == env.watch.requests[request].tag) begin
        if (retry >= 0 && reissue < 0 && r > retry) begin
          reissue = r;
        end
        if (retry < 0 && env.watch.requests[r].answer == HRSP_RETRY &&
            env.watch.requests[r].answered > env.watch.snoops[snoop].arrival) begin
          retry = r;
        end
      end
    end
    if (sea_tb_report::check(
            retry >= 0,
            "test",
            $sformatf(
                "no request of line 0x%0h got Retry after the GrantPending snoop arrived", line)
        )) begin
      retried_rounds++;
      void'(sea_tb_report::check(
          reissue >= 0 && env.watch.requests[reissue].op == env.watch.requests[retry].op,
          "test",
          $sformatf(
              "line 0x%0h: no %s re-issued with tag %s after Retry",
              line,
              d2h_req_name(
                  env.watch.requests[retry].op
              ),
              tag_name(
                  env.watch.requests[retry].tag
              ))
      ));

      // the mshr the snoop names holds it until the Retry (snoops)
      if (env.watch.requests[request].tag == named) begin
        named_rounds++;
        void'(sea_tb_report::check(
            env.watch.snoops[snoop].answered >= env.watch.requests[retry].answered,
            "test",
            $sformatf(
                "snoop to line 0x%0h naming %s answered at %0d, before the Retry at %0d",
                line,
                tag_name(
                    named
                ),
                env.watch.snoops[snoop].answered,
                env.watch.requests[retry].answered)
        ));
      end
    end
    sea_tb_report::info("test", $sformatf(
                        "round %0d: grant %s, re-miss %s after %0d fillers",
                        index,
                        tag_name(
                            named
                        ),
                        tag_name(
                            env.watch.requests[request].tag
                        ),
                        fillers
                        ));
  endtask

  virtual task body();
    for (int unsigned i = 0; i < rounds; i++) begin
      round(i);
    end
    figure("grant_pending_retry_named_rounds", real'(named_rounds), "rounds");
    void'(sea_tb_report::check(
        named_rounds >= 1,
        "test",
        $sformatf(
            "no round missed again with the tag the snoop names (%0d of %0d retried)",
            retried_rounds,
            rounds)
    ));
    env.final_readback(touched);
  endtask
endclass

// every snoop credit in use on dirty lines of one bank, with engine traffic elsewhere
class sea_test_dir_snoop_dirty_burst extends sea_test_base;
  int unsigned rounds = 6;
  bit running;
  bit sampling;
  int unsigned fewest_credits;

  function new(sea_tb_env env);
    super.new(env);
    budget = 300000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    env.host.peer.issue_percent = 0;
    home.fixed_latency = 1'b0;
    home.delay_min = '{20, 1, 20, 1};
    home.delay_max = '{60, 1, 60, 1};
  endfunction

  // a few accesses in flight a port, so the test's own stores find room in the port queues
  task engine(int unsigned port, logic [LINE_ADDR_W-1:0] lines[$]);
    while (running) begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      if (env.masters[port].outstanding() >= 3) begin
        @(posedge env.ctrl.clk);
        continue;
      end
      line = lines[$urandom%lines.size()];
      if ($urandom % 2) begin
        item = env.load_item({line, 6'd0}, 2);
      end else begin
        item = env.store_item({line, 6'($urandom % 2 * 32)}, random_beat(), $urandom);
      end
      env.masters[port].post(item);
    end
  endtask

  // snoop credits left at the home, every cycle of a burst
  task sample_credits();
    while (sampling) begin
      @(posedge env.ctrl.clk);
      if (env.host.home.h2d_credits[H2D_SNP] < fewest_credits) begin
        fewest_credits = env.host.home.h2d_credits[H2D_SNP];
      end
    end
  endtask

  virtual task body();
    logic [LINE_ADDR_W-1:0] hot[$];
    logic [LINE_ADDR_W-1:0] busy[$];
    int unsigned count;
    int unsigned fewest_all;
    longint unsigned latency_max;

    // twice the credits, so the home always has a snoop waiting for one
    count = 2 * H2D_SNP_CREDITS;
    for (int unsigned i = 0; i < count; i++) begin
      hot.push_back(fresh_line(i, 0));
    end
    for (int unsigned b = 0; b < sea_tb_cfg::banks; b++) begin
      if (b == 0 && sea_tb_cfg::banks > 1) begin
        continue;
      end
      for (int unsigned i = 0; i < sea_tb_cfg::ways + 4; i++) begin
        busy.push_back(env.conflict_line(i, b, 40));
      end
    end
    foreach (hot[i]) begin
      env.model.init_line(hot[i]);
      touch(hot[i]);
    end
    foreach (busy[i]) begin
      env.model.init_line(busy[i]);
      touch(busy[i]);
    end
    running = 1'b1;
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        engine(port, busy);
      join_none
    end

    fewest_all = H2D_SNP_CREDITS;
    for (int unsigned r = 0; r < rounds; r++) begin
      sea_axi_item items[$];
      int unsigned first;
      int unsigned forwarded;
      foreach (hot[i]) begin
        sea_axi_item item;
        item = new();
        item.kind = AXI_WRITE;
        item.addr = {hot[i], 6'd0};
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
      env.wait_cycles(20);

      first = env.watch.snoops.size();
      fewest_credits = H2D_SNP_CREDITS;
      sampling = 1'b1;
      fork
        sample_credits();
      join_none
      foreach (hot[i]) begin
        env.host.peer.start(hot[i], (i + r) % 2 ? PEER_STORE : PEER_LOAD);
      end
      repeat (4000) begin
        if (env.host.peer.outstanding() == 0) begin
          break;
        end
        @(posedge env.ctrl.clk);
      end
      sampling = 1'b0;
      void'(sea_tb_report::check(
          env.host.peer.outstanding() == 0, "test", "peer operations left after the burst"
      ));
      if (!sea_tb_report::check(
              env.watch.snoops.size() - first == count,
              "test",
              $sformatf(
                  "round %0d: %0d snoops for %0d dirty lines",
                  r,
                  env.watch.snoops.size() - first,
                  count)
          )) begin
        continue;
      end

      // every snoop forwards data, and the credits are all in use at some instant
      forwarded = 0;
      for (int unsigned s = first; s < env.watch.snoops.size(); s++) begin
        if (env.watch.snoops[s].answer inside {SRSP_I_FWD_M, SRSP_S_FWD_M}) begin
          forwarded++;
        end
      end
      void'(sea_tb_report::check(
          forwarded == count,
          "test",
          $sformatf(
              "round %0d: %0d of %0d snoops to modified lines forwarded data", r, forwarded, count)
      ));
      if (fewest_credits < fewest_all) begin
        fewest_all = fewest_credits;
      end
      void'(sea_tb_report::check(
          fewest_credits == 0,
          "test",
          $sformatf(
              "round %0d: at most %0d of %0d snoop credits in use",
              r,
              H2D_SNP_CREDITS - fewest_credits,
              H2D_SNP_CREDITS)
      ));
    end
    running = 1'b0;
    env.wait_ports_idle();
    latency_max = env.host.snoop_latency.latency_max;
    figure("snoop_dirty_burst_outstanding", real'(H2D_SNP_CREDITS - fewest_all), "snoops");
    figure("snoop_dirty_burst_latency_max", real'(latency_max), "cycles");
    env.final_readback(touched);
  endtask
endclass

// a snoop parked on the mshr of a miss with a long wait list is answered within the bound of
// the grant: it waits only for the oldest waiter the grant satisfies
class sea_test_dir_parked_snoop_wait_list extends sea_test_base;
  int unsigned rounds   = 8;
  int unsigned per_port = 4;
  int unsigned parked;

  function new(sea_tb_env env);
    super.new(env);
    budget = 300000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    env.host.peer.issue_percent = 0;
    home.fixed_latency = 1'b1;
    home.latency = 160;
    home.own_grant_e_percent = 0;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
      env.masters[p].id_count   = 16;
    end
  endfunction

  function sea_axi_item waiter(logic [LINE_ADDR_W-1:0] line, int unsigned kind, int unsigned slot);
    case (kind % 3)
      0: return env.load_item({line, 6'(slot % 2 * 32)}, 1);
      1: return env.store_item({line, 6'(slot % 2 * 32)}, random_beat(), $urandom);
      default: return env.atomic_item(WOP_FETCH_ADD, {line, 6'(slot % 8 * 8)}, 1'b1, 64'(slot + 1));
    endcase
  endfunction

  task round(int unsigned index);
    sea_axi_item items[$];
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    longint since;
    int request;
    int snoop;
    int unsigned slot;
    line = fresh_line(2000 + index, index % sea_tb_cfg::banks);
    env.model.init_line(line);
    touch(line);

    // GrantS in some rounds, so stores and atomics behind it are not satisfied
    env.host.home.grant_e_percent = index % 4 == 1 ? 0 : 100;

    // the home's snoop races the grant and waits on the channel until the wait list is long
    env.host.home.snoop_race_percent = 100;
    env.host.home.snoop_hold = 1'b1;
    since = longint'(sea_tb_report::cycle);
    if (index % 2 == 0) begin
      item = env.store_item({line, 6'd0}, random_beat());
    end else begin
      item = env.load_item({line, 6'd0}, 2);
    end
    env.masters[0].post(item);
    items.push_back(item);
    request = -1;
    repeat (400) begin
      foreach (env.watch.requests[r]) begin
        if (request < 0 && env.watch.requests[r].line == line && env.watch.requests[r].cycle >= since) begin
          request = r;
        end
      end
      if (request >= 0) begin
        break;
      end
      @(posedge env.ctrl.clk);
    end
    env.host.home.snoop_race_percent = 0;
    slot = 0;
    for (int unsigned k = 0; k < per_port; k++) begin
      for (int unsigned p = 0; p < env.ports; p++) begin
        item = waiter(line, k + p + index, slot);
        env.masters[p].post(item);
        items.push_back(item);
        slot++;
      end
    end
    env.wait_cycles(60);
    env.host.home.snoop_hold = 1'b0;
    foreach (items[i]) begin
      items[i].wait_done();
    end
    env.wait_cycles(50);
    if (!sea_tb_report::check(
            request >= 0, "test", $sformatf("no request for line 0x%0h", line)
        )) begin
      return;
    end
    snoop = -1;
    foreach (env.watch.snoops[s]) begin
      if (snoop < 0 && env.watch.snoops[s].line == line && env.watch.snoops[s].arrival >= since) begin
        snoop = s;
      end
    end
    if (!sea_tb_report::check(snoop >= 0, "test", $sformatf("no snoop for line 0x%0h", line))) begin
      return;
    end

    // parked: named the request and came before its grant
    if (env.watch.snoops[snoop].grant_pending &&
        env.watch.snoops[snoop].grant_tag == env.watch.requests[request].tag &&
        env.watch.snoops[snoop].arrival < env.watch.requests[request].answered) begin
      parked++;
    end
  endtask

  virtual task body();
    for (int unsigned i = 0; i < rounds; i++) begin
      round(i);
    end
    figure("parked_snoop_rounds", real'(parked), "rounds");
    figure("parked_snoop_latency_max", real'(env.host.snoop_latency.latency_max), "cycles");
    void'(sea_tb_report::check(
        parked >= rounds / 2,
        "test",
        $sformatf(
            "only %0d of %0d snoops arrived before their grant", parked, rounds)
    ));
    env.final_readback(touched);
  endtask
endclass

// a read held behind an earlier overlapping write with late data holds no read to another line
class sea_test_dir_read_pass extends sea_test_base;
  int unsigned rounds = 4;
  int unsigned others = 5;
  int unsigned hold_limit = 1500;

  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 160;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].rready_pct = 100;
      env.masters[p].bready_pct = 100;
    end
  endfunction

  function sea_axi_item read_with_id(logic [LINE_ADDR_W-1:0] line, int unsigned id);
    sea_axi_item item;
    item = env.load_item({line, 6'd0}, 2);
    item.id = AXI_ID_W'(id);
    item.id_fixed = 1'b1;
    return item;
  endfunction

  task round(int unsigned index);
    sea_axi_item write;
    sea_axi_item overlap;
    sea_axi_item same_id;
    sea_axi_item passing[$];
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_ADDR_W-1:0] other[$];
    int unsigned port;
    longint released;
    port = port_of(index);
    line = fresh_line(3000 + index * 16, index % sea_tb_cfg::banks);
    env.model.init_line(line);
    touch(line);
    for (int unsigned i = 0; i <= others; i++) begin
      other.push_back(fresh_line(3001 + index * 16 + i, (index + i) % sea_tb_cfg::banks));
      env.model.init_line(other[i]);
      touch(other[i]);
    end

    // half of the other lines hit
    for (int unsigned i = 0; i < others; i += 2) begin
      load_line(port, other[i], item);
    end

    // the write's address goes, its data is held
    env.masters[port].w_hold = 1'b1;
    write = new();
    write.kind = AXI_WRITE;
    write.addr = {line, 6'd0};
    write.len = 8'd1;
    write.id = AXI_ID_W'(1);
    write.id_fixed = 1'b1;
    write.wdata.push_back(random_beat());
    write.wdata.push_back(random_beat());
    write.wstrb.push_back('1);
    write.wstrb.push_back('1);
    env.masters[port].post(write);
    repeat (200) begin
      if (write.issue_cycle >= 0) begin
        break;
      end
      @(posedge env.ctrl.clk);
    end
    if (!sea_tb_report::check(
            write.issue_cycle >= 0,
            "test",
            $sformatf(
                "port %0d: write address not accepted while its data was held", port)
        )) begin
      env.masters[port].w_hold = 1'b0;
      write.wait_done();
      return;
    end

    // the overlapping read, a read with its id and reads with other ids
    overlap = read_with_id(line, 2);
    env.masters[port].post(overlap);
    same_id = read_with_id(other[others], 2);
    env.masters[port].post(same_id);
    for (int unsigned i = 0; i < others; i++) begin
      item = read_with_id(other[i], 3 + i);
      env.masters[port].post(item);
      passing.push_back(item);
    end
    repeat (hold_limit) begin
      bit all_done;
      all_done = 1'b1;
      foreach (passing[i]) begin
        all_done &= passing[i].done;
      end
      if (all_done) begin
        break;
      end
      @(posedge env.ctrl.clk);
    end
    released = longint'(sea_tb_report::cycle);
    env.masters[port].w_hold = 1'b0;
    write.wait_done();
    overlap.wait_done();
    same_id.wait_done();
    foreach (passing[i]) begin
      passing[i].wait_done();
      void'(sea_tb_report::check(
          passing[i].complete_cycle < released,
          "test",
          $sformatf(
              "port %0d: read of line 0x%0h (id %0d) was held %0d cycles behind a write to line 0x%0h, done at %0d after the data came at %0d",
              port,
              passing[i].addr[AXI_ADDR_W-1:LINE_OFF_W],
              passing[i].id,
              hold_limit,
              line,
              passing[i].complete_cycle,
              released)
      ));
    end
    void'(sea_tb_report::check(
        overlap.rdata.size() == 2 && overlap.rdata[0] == write.wdata[0] &&
            overlap.rdata[1] == write.wdata[1],
        "test",
        $sformatf(
            "port %0d: the read overlapping the write to line 0x%0h missed its data", port, line)
    ));
    void'(sea_tb_report::check(
        same_id.complete_cycle >= overlap.complete_cycle,
        "test",
        $sformatf(
            "port %0d: read id 2 of line 0x%0h finished before the earlier read id 2",
            port,
            other[others])
    ));
  endtask

  virtual task body();
    for (int unsigned i = 0; i < rounds; i++) begin
      round(i);
    end
    env.final_readback(touched);
  endtask
endclass
