// quiet link, fixed 160-cycle home, ports without gaps
virtual class sea_test_hclosure_base extends sea_test_base;
  longint unsigned poison_beats;
  string poison_seen;

  function new(sea_tb_env env);
    super.new(env);
    budget = 600000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 160;
    env.host.home.grant_e_percent = 100;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
      env.masters[p].rready_pct = 100;
      env.masters[p].bready_pct = 100;
    end
  endfunction

  // lines of a region no other test class uses
  function logic [LINE_ADDR_W-1:0] region_line(int unsigned index, int unsigned bank = 0);
    return env.pool_base[AXI_ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(48'h30_0000) +
        LINE_ADDR_W'(index * sea_tb_cfg::banks + bank);
  endfunction

  function logic [31:0] counter_delta(logic [31:0] later, logic [31:0] earlier);
    return later - earlier;
  endfunction

  task read_register(logic [APB_ADDR_W-1:0] offset, output logic [31:0] value);
    env.apb.read_ok(offset, value);
  endtask

  // line requests counted as hits or misses, read once every earlier event has landed
  task lookups(output logic [31:0] value);
    logic [31:0] hits;
    logic [31:0] misses;
    env.wait_cycles(4);
    read_register(REG_CNT_HIT, hits);
    read_register(REG_CNT_MISS, misses);
    value = hits + misses;
  endtask

  function sea_axi_item line_write(logic [LINE_ADDR_W-1:0] line, logic [LINE_W-1:0] data);
    sea_axi_item item;
    item = new();
    item.kind = AXI_WRITE;
    item.addr = {line, 6'd0};
    item.len = 8'd1;
    item.wdata.push_back(data[255:0]);
    item.wdata.push_back(data[511:256]);
    item.wstrb.push_back('1);
    item.wstrb.push_back('1);
    return item;
  endfunction

  function int requests_since(logic [LINE_ADDR_W-1:0] line, longint since, d2h_req_op_e op);
    int count;
    count = 0;
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since &&
          env.watch.requests[i].op == op) begin
        count++;
      end
    end
    return count;
  endfunction

  task wait_request(logic [LINE_ADDR_W-1:0] line, longint since, int unsigned timeout_cycles,
                    output longint seen);
    longint start;
    start = longint'(sea_tb_report::cycle);
    seen  = -1;
    while (longint'(sea_tb_report::cycle) - start < timeout_cycles) begin
      foreach (env.watch.requests[i]) begin
        if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since &&
            env.watch.requests[i].op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE}) begin
          seen = env.watch.requests[i].cycle;
          return;
        end
      end
      @(posedge env.ctrl.clk);
    end
  endtask

  // poisoned data beats of any kind on d2h DATA
  task watch_poison();
    forever begin
      @(negedge env.ctrl.clk);
      if (env.link.rst_n === 1'b1 && env.link.d2h_data_valid === 1'b1 &&
          env.link.d2h_data_poison === 1'b1) begin
        poison_beats++;
        poison_seen = $sformatf("kind %0d tag 0x%0h beat %0d at cycle %0d", env.link.d2h_data_kind,
                                env.link.d2h_data_tag, env.link.d2h_data_beat,
                                sea_tb_report::cycle + 1);
      end
    end
  endtask
endclass

// a WRAP burst whose window of two lines starts in mid-line makes one line request a line
class sea_test_dir_wrap_line_once extends sea_test_hclosure_base;
  int unsigned max_delay = 12;
  int unsigned count_errors;
  int unsigned torn_lines;

  function new(sea_tb_env env);
    super.new(env);
  endfunction

  // AWSIZE 5, AWLEN 3 at line * 64 + 32: beats in line (upper half), line + 1, line + 1, line
  function sea_axi_item wrap_item(axi_kind_e kind, logic [LINE_ADDR_W-1:0] line,
                                  logic [LINE_W-1:0] first, logic [LINE_W-1:0] second);
    sea_axi_item item;
    item = new();
    item.kind = kind;
    item.burst = 2'(AXI_BURST_WRAP);
    item.size = 3'd5;
    item.len = 8'd3;
    item.addr = {line, 6'd32};
    if (kind == AXI_WRITE) begin
      item.wdata.push_back(first[511:256]);
      item.wdata.push_back(second[255:0]);
      item.wdata.push_back(second[511:256]);
      item.wdata.push_back(first[255:0]);
      repeat (4) item.wstrb.push_back('1);
    end
    return item;
  endfunction

  function logic [LINE_W-1:0] wrap_first_line(sea_axi_item item);
    return {item.rdata[0], item.rdata[3]};
  endfunction

  // the count of line requests, as a finding for the case or an empty string
  task lookups_finding(logic [31:0] earlier, int unsigned expected, output string finding);
    logic [31:0] later;
    lookups(later);
    finding = "";
    if (counter_delta(later, earlier) != expected) begin
      count_errors++;
      finding = $sformatf("CNT_HIT + CNT_MISS rose by %0d for %0d line requests",
                          counter_delta(later, earlier), expected);
    end
  endtask

  function string half_source(logic [255:0] seen, logic [255:0] one, logic [255:0] other);
    if (seen == one) return "the first";
    if (seen == other) return "the second";
    return "neither";
  endfunction

  // one line request of each burst for the line: its value is one write whole, or one snapshot
  function string whole_finding(logic [LINE_W-1:0] seen, logic [LINE_W-1:0] one,
                                logic [LINE_W-1:0] other);
    if (seen == one || seen == other) begin
      return "";
    end
    torn_lines++;
    return $sformatf("line holds lower half from %s and upper half from %s", half_source(
                     seen[255:0], one[255:0], other[255:0]), half_source(
                     seen[511:256], one[511:256], other[511:256]));
  endfunction

  function void report(string what, string data_finding, string count_finding);
    string joined;
    joined = data_finding;
    if (count_finding != "") begin
      joined = joined == "" ? count_finding : {joined, ", ", count_finding};
    end
    void'(sea_tb_report::check(joined == "", "test", {what, ": ", joined}));
  endfunction

  // one port: the counter figure alone
  task alone(int unsigned index);
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_W-1:0] first;
    logic [LINE_W-1:0] second;
    logic [31:0] earlier;
    sea_axi_item item;
    string what;
    string data_finding;
    string count_finding;
    line = region_line(4 * index);
    what = $sformatf("burst pair %0d line 0x%0h", index, line);
    env.model.init_line(line);
    env.model.init_line(line + 1);
    touch(line);
    touch(line + 1);
    first  = random_line();
    second = random_line();
    lookups(earlier);
    item = wrap_item(AXI_WRITE, line, first, second);
    env.run_item(0, item);
    item = wrap_item(AXI_READ, line, '0, '0);
    env.run_item(0, item);
    data_finding = whole_finding(wrap_first_line(item), first, first);
    lookups_finding(earlier, 4, count_finding);
    report(what, data_finding, count_finding);
  endtask

  // scenario 0: WRAP write against a whole-line write of the line from another port, 1: WRAP
  // write against a whole-line read, 2: WRAP read against a whole-line write
  task race(int unsigned scenario, int unsigned delay, bit warm, int unsigned index);
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_W-1:0] old_value;
    logic [LINE_W-1:0] first;
    logic [LINE_W-1:0] second;
    logic [LINE_W-1:0] other;
    logic [31:0] earlier;
    sea_axi_item wrap;
    sea_axi_item item;
    sea_axi_item check;
    int unsigned expected;
    string what;
    string data_finding;
    string count_finding;
    line = region_line(4 * index);
    what = $sformatf(
        "scenario %0d delay %0d %s line 0x%0h", scenario, delay, warm ? "warm" : "cold", line);
    env.model.init_line(line);
    env.model.init_line(line + 1);
    touch(line);
    touch(line + 1);
    if (warm) begin
      old_value = random_line();
      item = line_write(line, old_value);
      env.run_item(0, item);
      item = line_write(line + 1, random_line());
      env.run_item(0, item);
    end else begin
      old_value = env.host.home.read_memory(line);
    end
    first  = random_line();
    second = random_line();
    other  = random_line();
    lookups(earlier);
    wrap = wrap_item(scenario == 2 ? AXI_READ : AXI_WRITE, line, first, second);
    item = scenario == 1 ? env.load_item({line, 6'd0}, 2) : line_write(line, other);
    fork
      env.masters[0].post(wrap);
      begin
        env.wait_cycles(delay);
        env.masters[1].post(item);
      end
    join
    wrap.wait_done();
    item.wait_done();
    expected = 3;
    case (scenario)
      0: begin
        check = env.load_item({line, 6'd0}, 2);
        env.run_item(0, check);
        expected = 4;
        data_finding = whole_finding({check.rdata[1], check.rdata[0]}, first, other);
      end
      1: data_finding = whole_finding({item.rdata[1], item.rdata[0]}, old_value, first);
      default: data_finding = whole_finding(wrap_first_line(wrap), old_value, other);
    endcase
    lookups_finding(earlier, expected, count_finding);
    report(what, data_finding, count_finding);
  endtask

  virtual task body();
    int unsigned index;
    index = 0;
    if (env.ports < 2) begin
      for (int unsigned i = 0; i < 40; i++) begin
        alone(index++);
      end
    end else begin
      for (int unsigned delay = 0; delay < max_delay; delay++) begin
        for (int unsigned scenario = 0; scenario < 3; scenario++) begin
          race(scenario, delay, delay % 2 == 0, index++);
        end
      end
    end
    figure("wrap_line_once_count_errors", real'(count_errors), "cases");
    figure("wrap_line_once_torn_lines", real'(torn_lines), "cases");
    env.final_readback(touched);
  endtask
endclass

// two whole-word stores to each of 640 fresh lines of one bank, at most 32 outstanding a port:
// an MSHR that frees while its bank is full is allocated again within the bound
class sea_test_dir_store_stream_one_bank extends sea_test_perf_stream;
  int unsigned stream_lines = 640;
  int unsigned stores_per_line = 2;

  // a request leaves the bank a cycle before d2h REQ, a data beat reaches it two cycles after h2d
  // DATA
  int unsigned link_margin = 3;

  function new(sea_tb_env env);
    super.new(env);
    budget = 600000;
  endfunction

  virtual function void configure();
    super.configure();
    env.host.home.grant_e_percent = 100;
    foreach (env.masters[p]) begin
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
      env.masters[p].bready_pct = 100;
      env.masters[p].id_count   = 16;
      env.masters[p].max_writes = 32;
    end
  endfunction

  task store_loop(int unsigned port, int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = env.pool_base[AXI_ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(48'h28_0000) +
          LINE_ADDR_W'((port * count + i) * sea_tb_cfg::banks);
      env.model.init_line(line);
      for (int unsigned half = 0; half < stores_per_line; half++) begin
        sea_axi_item item;
        item = env.store_item({line, 6'(32 * half)}, random_beat());
        env.masters[port].post(item);
      end
      if (i % 16 == 0) begin
        touch(line);
      end
    end
  endtask

  virtual task body();
    int unsigned per_port;
    int unsigned unserved;
    per_port = stream_lines / env.ports;
    watching = 1'b1;
    fork
      watch_reuse();
    join_none
    measuring = 1'b1;
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        store_loop(port, per_port);
      join_none
    end
    env.wait_cycles(200);
    env.wait_ports_idle();
    measuring = 1'b0;
    env.wait_cycles(MSHR_REUSE_OVERHEAD_CYCLES + link_margin + 1);
    unserved = 0;
    for (int unsigned b = 0; b < sea_tb_cfg::banks; b++) begin
      unserved += freed[b].size();
    end
    watching = 1'b0;
    figure("store_stream_one_bank_reuse_link_max", real'(reuse_max), "cycles");
    figure("store_stream_one_bank_reuse_max", real'(reuse_max - link_margin), "cycles");
    figure("store_stream_one_bank_reuse_events", real'(reuse_count), "reuses");
    figure("store_stream_one_bank_link_over_12", real'(reuse_late), "reuses");
    figure("store_stream_one_bank_unserved", real'(unserved), "frees");
    void'(sea_tb_report::check(
        reuse_count >= 8,
        "test",
        $sformatf(
            "only %0d mshr reuses in a full bank for %0d lines", reuse_count, stream_lines)
    ));
    void'(sea_tb_report::check(
        reuse_max <= longint'(MSHR_REUSE_OVERHEAD_CYCLES + link_margin),
        "test",
        $sformatf(
            "an mshr reuse in a full bank came %0d cycles after the last data beat on h2d DATA, %0d beyond the host latency, bound %0d",
            reuse_max,
            reuse_max - link_margin,
            MSHR_REUSE_OVERHEAD_CYCLES)
    ));
    env.final_readback(touched);
  endtask
endclass

// a store behind GrantS replays and upgrades, and its line request is counted once
class sea_test_dir_upgrade_count extends sea_test_hclosure_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.host.home.grant_e_percent = 0;
    env.host.home.own_grant_e_percent = 0;
  endfunction

  virtual task body();
    int unsigned reached;
    reached = 0;
    for (int unsigned i = 0; i < 6; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      logic [31:0] hits;
      logic [31:0] misses;
      logic [31:0] demand;
      sea_axi_item load;
      sea_axi_item store;
      longint since;
      int unsigned gap;
      string what;
      line = region_line(2000 + i);
      gap  = 1 + i % 3;
      what = $sformatf("line 0x%0h, %s %0d cycles after the load", line, i < 3 ? "store" :
                       "fetch-add", gap);
      env.model.init_line(line);
      touch(line);
      env.apb.write_ok(REG_CNT_CTRL, 32'h1);
      env.wait_cycles(4);
      since = longint'(sea_tb_report::cycle);
      load  = env.load_item({line, 6'd0}, 2);
      store = i < 3 ? env.store_item({line, 6'd0}, random_beat()) :
          env.atomic_item(WOP_FETCH_ADD, {line, 6'd8}, 1'b1, 64'h11);
      fork
        env.masters[0].post(load);
        begin
          env.wait_cycles(gap);
          env.masters[1%env.ports].post(store);
        end
      join
      load.wait_done();
      store.wait_done();
      env.wait_cycles(8);
      read_register(REG_CNT_HIT, hits);
      read_register(REG_CNT_MISS, misses);
      read_register(REG_CNT_DEMAND_MISS, demand);
      if (requests_since(line, since, DREQ_RD_SHARED) == 1 &&
          requests_since(line, since, DREQ_UPGRADE) == 1 &&
          requests_since(line, since, DREQ_RD_OWN) == 0) begin
        reached++;
      end else begin
        sea_tb_report::info("test", $sformatf("%s: no RdShared then Upgrade", what));
      end
      void'(sea_tb_report::check(
          hits + misses == 32'd2,
          "test",
          $sformatf(
              "%s: CNT_HIT %0d + CNT_MISS %0d for two line requests", what, hits, misses)
      ));
      void'(sea_tb_report::check(
          demand == 32'(requests_since(line, since, DREQ_RD_SHARED) +
                         requests_since(line, since, DREQ_RD_OWN) +
                         requests_since(line, since, DREQ_UPGRADE)),
          "test",
          $sformatf(
              "%s: CNT_DEMAND_MISS %0d for %0d link requests",
              what,
              demand,
              requests_since(
                  line, since, DREQ_RD_SHARED
              ) + requests_since(
                  line, since, DREQ_RD_OWN
              ) + requests_since(
                  line, since, DREQ_UPGRADE
              ))
      ));
    end
    figure("upgrade_count_cases", real'(reached), "cases");
    void'(sea_tb_report::check(
        reached >= 4, "test", $sformatf("only %0d of 6 cases sent RdShared then Upgrade", reached)
    ));
    env.final_readback(touched);
  endtask
endclass

// a prefetch granted E holds the line shared, so a store to it upgrades first
class sea_test_dir_prefetch_e_store extends sea_test_hclosure_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    logic [LINE_ADDR_W-1:0] base;
    logic [LINE_ADDR_W-1:0] ahead[$];
    longint since;
    logic [31:0] control;
    int unsigned upgraded;
    base = region_line(3000 * sea_tb_cfg::banks);
    since = longint'(sea_tb_report::cycle);

    // stride engines on, the reserve below the smallest bank's MSHR count
    control = 32'h0040_0001;
    control[11:4] = 8'(sea_tb_cfg::mshrs / sea_tb_cfg::banks > 4 ? 4 :
                       sea_tb_cfg::mshrs / sea_tb_cfg::banks - 1);
    env.apb.write_ok(REG_PF_CTRL, control);

    for (int unsigned k = 0; k < 12; k++) begin
      sea_axi_item item;
      env.model.init_line(base + k);
      touch(base + k);
      item = env.load_item({base + LINE_ADDR_W'(k), 6'd0}, 2);
      item.stream = STREAM_ID_W'(9);
      env.run_item(0, item);
      env.wait_cycles(40);
    end
    env.wait_cycles(400);
    env.quiesce();
    env.apb.write_ok(REG_PF_CTRL, control & ~32'h3);

    // lines ahead of the stream that were fetched and never demanded
    foreach (env.watch.requests[r]) begin
      if (env.watch.requests[r].cycle >= since && env.watch.requests[r].op == DREQ_RD_SHARED &&
          env.watch.requests[r].line >= base + 12 && env.watch.requests[r].line < base + 64 &&
          env.watch.requests[r].answered >= 0 && ahead.size() < 6) begin
        ahead.push_back(env.watch.requests[r].line);
      end
    end
    figure("prefetch_e_store_lines", real'(ahead.size()), "lines");
    void'(sea_tb_report::check(
        ahead.size() != 0, "test", "no line ahead of the trained stream was prefetched"
    ));

    upgraded = 0;
    foreach (ahead[i]) begin
      sea_axi_item item;
      int found;
      env.model.init_line(ahead[i]);
      touch(ahead[i]);
      item = env.store_item({ahead[i], 6'd0}, random_beat());
      item.stream = STREAM_ID_W'(10);
      env.run_item(0, item);
      found = -1;
      foreach (env.watch.requests[r]) begin
        if (env.watch.requests[r].line == ahead[i] && env.watch.requests[r].cycle >= item.issue_cycle &&
            env.watch.requests[r].op inside {DREQ_UPGRADE, DREQ_RD_OWN} &&
            env.watch.requests[r].answered >= 0 &&
            env.watch.requests[r].answered <= item.complete_cycle &&
            env.watch.requests[r].answer == HRSP_GRANT_M) begin
          found = r;
        end
      end
      if (found >= 0) begin
        upgraded++;
      end
      void'(sea_tb_report::check(
          found >= 0,
          "test",
          $sformatf(
              "store to prefetched line 0x%0h (granted E) completed at cycle %0d with no Upgrade and GrantM before it",
              ahead[i],
              item.complete_cycle)
      ));
    end
    figure("prefetch_e_store_upgraded", real'(upgraded), "lines");
    env.final_readback(touched);
  endtask
endclass

// ERR_INJECT written again around the cycle in which the bank applies the armed injection
class sea_test_dir_inject_rewrite extends sea_test_hclosure_base;
  int unsigned max_delay = 28;
  int unsigned first_word = 3;
  int unsigned second_word = 9;
  bit other_bank_only;
  int unsigned outcomes[3];
  int unsigned failures;

  function new(sea_tb_env env);
    super.new(env);
  endfunction

  // the first error record after a load of the line: word, or -1 when none
  task logged_word(int unsigned port, logic [LINE_ADDR_W-1:0] line, output int word);
    logic [31:0] status;
    logic [31:0] type_value;
    logic [31:0] syndrome;
    sea_axi_item item;
    clear_error_log();
    load_line(port, line, item);
    env.wait_cycles(6);
    env.apb.read_ok(REG_ERR_STATUS, status);
    env.apb.read_ok(REG_ERR_TYPE, type_value);
    env.apb.read_ok(REG_ERR_SYNDROME, syndrome);
    word = -1;
    if (status[0]) begin
      void'(sea_tb_report::check(
          type_value[3:0] == ERR_DATA_CE,
          "test",
          $sformatf(
              "line 0x%0h: ERR_TYPE %0d, expected DATA_CE", line, type_value[3:0])
      ));
      word = int'(syndrome[11:8]);
    end
    clear_error_log();
  endtask

  task case_at(int unsigned bank, int unsigned other_bank, int unsigned delay,
               int unsigned index);
    logic [LINE_ADDR_W-1:0] target;
    logic [LINE_ADDR_W-1:0] spare;
    logic [31:0] value;
    logic [31:0] ce_earlier;
    logic [31:0] ue_earlier;
    logic [31:0] ce_later;
    logic [31:0] ue_later;
    sea_axi_item item;
    bit armed_after;
    bit applied;
    int first_seen;
    int second_seen;
    int unsigned events;
    string what;
    string problem;
    target = region_line(4000 + 2 * index, bank);
    spare  = region_line(4001 + 2 * index, other_bank);
    what   = $sformatf("bank %0d then bank %0d, rewrite %0d cycles after the store", bank,
                     other_bank, delay);
    env.model.init_line(target);
    env.model.init_line(spare);
    store_line(0, target, random_line(), item);
    store_line(0, spare, random_line(), item);
    env.wait_cycles(8);
    clear_error_log();
    error_counts(ce_earlier, ue_earlier);

    inject(1'b1, 1'b0, 1'b0, 5, 0, bank, first_word);
    item = line_write(target, random_line());
    fork
      env.masters[0].post(item);
      begin
        env.wait_cycles(delay);
        inject(1'b1, 1'b0, 1'b0, 7, 0, other_bank, second_word);
      end
    join
    item.wait_done();
    env.wait_cycles(8);
    env.apb.read_ok(REG_ERR_INJECT, value);
    armed_after = value[0];

    // an injection still armed goes to the next write of its bank
    applied = 1'b1;
    second_seen = -1;
    if (armed_after) begin
      store_line(0, spare, random_line(), item);
      wait_injected(applied, 400);
    end
    logged_word(0, target, first_seen);
    if (armed_after) begin
      logged_word(0, spare, second_seen);
    end
    error_counts(ce_later, ue_later);
    events = (first_seen >= 0 ? 1 : 0) + (second_seen >= 0 ? 1 : 0);

    // the first injection applied and the second armed, the second written over the first
    // before the store reached the bank, or the store's write in the cycle after the rewrite,
    // in which the bank applies no arming
    problem = "";
    if (first_seen == int'(first_word)) begin
      outcomes[0]++;
      if (!armed_after) begin
        problem = "the first injection was applied, and ARM of the second read 0 with nothing applied";
      end
    end else if (first_seen == int'(second_word)) begin
      outcomes[1]++;
      if (bank != other_bank || armed_after) begin
        problem = $sformatf("the store took the injection written for bank %0d, ARM %0d afterwards",
                            other_bank, armed_after);
      end
    end else begin
      outcomes[2]++;
      if (!armed_after || first_seen >= 0) begin
        problem = $sformatf("the store shows error word %0d, ARM %0d afterwards", first_seen,
                            armed_after);
      end
    end
    if (problem == "" && armed_after && !applied) begin
      problem = $sformatf("ARM still set after a full-line store to bank %0d", other_bank);
    end
    if (problem == "" && armed_after && second_seen != int'(second_word)) begin
      problem = $sformatf("the second injection, armed after the store, shows at word %0d",
                          second_seen);
    end
    if (problem == "" && (counter_delta(ce_later, ce_earlier) != events || ue_later != ue_earlier))
        begin
      problem = $sformatf("ERR_CE_COUNT +%0d ERR_UE_COUNT +%0d for %0d corrected words",
                          counter_delta(ce_later, ce_earlier), counter_delta(ue_later, ue_earlier),
                          events);
    end
    if (problem != "") begin
      failures++;
      sea_tb_report::error("test", $sformatf("%s (line 0x%0h): %s", what, target, problem));
    end else begin
      sea_tb_report::passed_check();
    end
    touch(target);
    touch(spare);
  endtask

  virtual task body();
    int unsigned index;
    index = 0;
    void'(sea_tb_report::check(
        !other_bank_only || sea_tb_cfg::banks > 1, "test", "another bank needs two banks"
    ));
    for (int unsigned delay = 0; delay < max_delay; delay++) begin
      case_at(0, other_bank_only ? 1 : 0, delay, index++);
    end
    figure("inject_rewrite_first_applied", real'(outcomes[0]), "cases");
    figure("inject_rewrite_replaced", real'(outcomes[1]), "cases");
    figure("inject_rewrite_other_bank_first", real'(outcomes[2]), "cases");
    figure("inject_rewrite_failures", real'(failures), "cases");
    void'(sea_tb_report::check(
        outcomes[0] != 0, "test", "no rewrite came after the first injection was applied"
    ));
    env.final_readback(touched);
  endtask
endclass

// single-bit tag errors in two ways of one set, one of them a line in M, found by one lookup
// and met by a snoop, a store or an evicting miss right behind it
class sea_test_dir_tag_ce_pair extends sea_test_hclosure_base;
  int unsigned max_delay = 8;
  int unsigned wrong_writebacks;
  int unsigned snoops_without_data;
  int unsigned doubled_requests;

  function new(sea_tb_env env);
    super.new(env);
    budget = 1500000;
  endfunction

  virtual function void configure();
    super.configure();
    env.host.home.expect_dirty_writeback = 1'b1;
    env.host.peer.partial_store_percent = 0;
  endfunction

  function logic [LINE_ADDR_W-1:0] set_line(int unsigned set, int unsigned index);
    return env.conflict_line(index + 8, 0, set);
  endfunction

  function bit in_list(logic [LINE_ADDR_W-1:0] line, logic [LINE_ADDR_W-1:0] lines[$]);
    foreach (lines[i]) begin
      if (lines[i] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // arm a tag injection and wait until a tag write of bank 0 takes it
  task arm_tag(int unsigned bit0, bit double_bit, int unsigned bit1, string what);
    bit applied;
    inject(1'b0, double_bit, 1'b0, bit0, bit1, 0, 0);
    wait_injected(applied, 600);
    void'(sea_tb_report::check(applied, "test", $sformatf("%s: tag injection never applied",
                                                            what)));
  endtask

  // a load miss of the clean line and a store miss of the dirty line, each fill taking one
  // injection with no lookup of the set between them
  task place(logic [LINE_ADDR_W-1:0] clean, logic [LINE_ADDR_W-1:0] dirty, bit dirty_first,
             int unsigned bit0, int unsigned bit1, string what);
    sea_axi_item first;
    sea_axi_item second;
    logic [LINE_ADDR_W-1:0] first_line;
    logic [LINE_ADDR_W-1:0] second_line;
    longint since;
    longint seen;
    first_line  = dirty_first ? dirty : clean;
    second_line = dirty_first ? clean : dirty;
    first = first_line == dirty ? line_write(dirty, random_line()) :
        env.load_item({clean, 6'd0}, 2);
    second = second_line == dirty ? line_write(dirty, random_line()) :
        env.load_item({clean, 6'd0}, 2);
    since = longint'(sea_tb_report::cycle);
    env.masters[0].post(first);
    wait_request(first_line, since, 400, seen);
    env.wait_cycles(60);
    env.masters[0].post(second);
    wait_request(second_line, since, 400, seen);
    void'(sea_tb_report::check(seen >= 0, "test", $sformatf("%s: no link request for line 0x%0h",
                                                            what, second_line)));
    arm_tag(bit0, 1'b0, 0, {what, " first fill"});
    arm_tag(bit1, 1'b0, 0, {what, " second fill"});
    first.wait_done();
    second.wait_done();
  endtask

  // variant 0 snoops the dirty line, 1 stores to it, 2 misses twice and evicts
  task episode(int unsigned variant, bit dirty_first, int unsigned delay, int unsigned set);
    logic [LINE_ADDR_W-1:0] clean;
    logic [LINE_ADDR_W-1:0] dirty;
    logic [LINE_ADDR_W-1:0] lines[$];
    logic [LINE_ADDR_W-1:0] fillers[$];
    logic [LINE_ADDR_W-1:0] misses[$];
    logic [LINE_ADDR_W-1:0] lookup;
    logic [31:0] ce_before;
    logic [31:0] ue_before;
    logic [31:0] ce_after;
    logic [31:0] ue_after;
    logic [31:0] ce_final;
    logic [31:0] ue_final;
    longint unsigned poison_before;
    longint trigger;
    sea_axi_item item;
    sea_axi_item follower;
    int unsigned bit0;
    int unsigned bit1;
    int snoop;
    string what;
    what = $sformatf("set 0x%0x variant %0d %s first delay %0d", set, variant,
                     dirty_first ? "dirty" : "clean", delay);
    clean = set_line(set, 0);
    dirty = set_line(set, 1);
    lines.push_back(clean);
    lines.push_back(dirty);
    if (variant == 2) begin
      for (int unsigned w = 0; w + 2 < sea_tb_cfg::ways; w++) begin
        fillers.push_back(set_line(set, 2 + w));
      end
      for (int unsigned m = 0; m < 2; m++) begin
        misses.push_back(set_line(set, 2 + sea_tb_cfg::ways + m));
      end
    end
    foreach (fillers[i]) lines.push_back(fillers[i]);
    foreach (misses[i]) lines.push_back(misses[i]);
    foreach (lines[i]) begin
      env.model.init_line(lines[i]);
      touch(lines[i]);
    end
    foreach (fillers[i]) begin
      load_line(port_of(i), fillers[i], item);
    end
    env.wait_cycles(8);
    clear_error_log();
    error_counts(ce_before, ue_before);
    poison_before = poison_beats;

    // a tag bit of each entry's first copy
    bit0 = (set + 1) % 6;
    bit1 = (bit0 + 3) % 6;
    place(clean, dirty, dirty_first, bit0, bit1, what);
    env.wait_cycles(4);

    // a lookup that corrects one of them, and the second access right behind it
    lookup = variant == 2 ? fillers[0] : clean;
    trigger = longint'(sea_tb_report::cycle);
    item = env.load_item({lookup, 6'd0}, 2);
    fork
      env.masters[0].post(item);
      begin
        env.wait_cycles(delay);
        case (variant)
          0: env.host.peer.start(dirty, PEER_STORE);
          1: begin
            follower = env.store_item({dirty, 6'd8}, random_beat(), 32'h0000_ff00);
            env.masters[1%env.ports].post(follower);
          end
          default: begin
            follower = env.load_item({misses[0], 6'd0}, 2);
            env.masters[1%env.ports].post(follower);
            item = env.load_item({misses[1], 6'd0}, 2);
            env.masters[0].post(item);
          end
        endcase
      end
    join
    env.quiesce();
    env.wait_cycles(8);
    error_counts(ce_after, ue_after);

    // the snoop found the dirty line and forwarded its data
    if (variant == 0) begin
      snoop = -1;
      foreach (env.watch.snoops[i]) begin
        if (env.watch.snoops[i].line == dirty && env.watch.snoops[i].arrival >= trigger) begin
          snoop = i;
        end
      end
      if (snoop < 0 || env.watch.snoops[snoop].answer != SRSP_I_FWD_M) begin
        snoops_without_data++;
      end
      void'(sea_tb_report::check(
          snoop >= 0 && env.watch.snoops[snoop].answer == SRSP_I_FWD_M,
          "test",
          $sformatf(
              "%s: snoop of the dirty line 0x%0h answered %s (arrived %0d), expected RspIFwdM",
              what,
              dirty,
              snoop < 0 ? "never" : snoop_response_name(2'(env.watch.snoops[snoop].answer)),
              snoop < 0 ? -1 : env.watch.snoops[snoop].arrival)
      ));
    end

    // no request for a line the device held, no writeback of an address the set never held
    foreach (env.watch.requests[r]) begin
      if (env.watch.requests[r].cycle < trigger) begin
        continue;
      end
      if (env.watch.requests[r].op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN} &&
          !in_list(env.watch.requests[r].line, lines)) begin
        wrong_writebacks++;
        sea_tb_report::error("test", $sformatf(
                             "%s: %s of line 0x%0h at cycle %0d, a line the set never held",
                             what,
                             d2h_req_name(env.watch.requests[r].op),
                             env.watch.requests[r].line,
                             env.watch.requests[r].cycle
                             ));
      end
      if (env.watch.requests[r].op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE} &&
          (env.watch.requests[r].line == clean || env.watch.requests[r].line == dirty)) begin
        doubled_requests++;
        sea_tb_report::error("test", $sformatf(
                             "%s: %s of line 0x%0h at cycle %0d while the device held the line valid",
                             what,
                             d2h_req_name(env.watch.requests[r].op),
                             env.watch.requests[r].line,
                             env.watch.requests[r].cycle
                             ));
      end
    end
    void'(sea_tb_report::check(
        poison_beats == poison_before,
        "test",
        $sformatf(
            "%s: %0d poisoned data beats on d2h DATA, the last of %s",
            what,
            poison_beats - poison_before,
            poison_seen)
    ));

    // both errors corrected and logged, none uncorrectable, and none left in the set
    foreach (lines[i]) begin
      if (!(variant == 0 && lines[i] == dirty)) begin
        load_line(port_of(i), lines[i], item);
      end
    end
    env.wait_cycles(8);
    error_counts(ce_final, ue_final);
    void'(sea_tb_report::check(
        counter_delta(
            ce_after, ce_before
        ) >= 1 && counter_delta(
            ce_after, ce_before
        ) <= 2 && ue_after == ue_before,
        "test",
        $sformatf(
            "%s: ERR_CE_COUNT +%0d ERR_UE_COUNT +%0d for two single-bit tag errors",
            what,
            counter_delta(
                ce_after, ce_before
            ),
            counter_delta(
                ue_after, ue_before
            ))
    ));
    void'(sea_tb_report::check(
        ce_final == ce_after && ue_final == ue_before,
        "test",
        $sformatf(
            "%s: reading the set back logged %0d more correctable and %0d uncorrectable errors",
            what,
            counter_delta(
                ce_final, ce_after
            ),
            counter_delta(
                ue_final, ue_before
            ))
    ));
  endtask

  virtual task body();
    int unsigned set;
    fork
      watch_poison();
    join_none
    set = 1;
    for (int unsigned variant = 0; variant < 3; variant++) begin
      for (int unsigned order = 0; order < 2; order++) begin
        for (int unsigned delay = 0; delay < max_delay; delay++) begin
          episode(variant, order == 1, delay, set);
          set = (set + 1) % sea_tb_cfg::sets();
        end
      end
    end
    figure("tag_ce_pair_wrong_writebacks", real'(wrong_writebacks), "writebacks");
    figure("tag_ce_pair_snoops_without_data", real'(snoops_without_data), "snoops");
    figure("tag_ce_pair_doubled_requests", real'(doubled_requests), "requests");
    env.final_readback(touched);
  endtask
endclass

// a correction of a tag entry pending while a fill installs into the same way
class sea_test_dir_tag_ce_fill extends sea_test_dir_tag_ce_pair;
  int unsigned early_injections;

  function new(sea_tb_env env);
    super.new(env);
  endfunction

  task fill_case(int unsigned set, int offset, bit double_bit);
    logic [LINE_ADDR_W-1:0] lines[$];
    logic [LINE_ADDR_W-1:0] target;
    logic [31:0] ce_before;
    logic [31:0] ue_before;
    logic [31:0] ce_after;
    logic [31:0] ue_after;
    logic [31:0] ce_final;
    logic [31:0] ue_final;
    longint unsigned poison_before;
    longint since;
    longint sent;
    longint applied_at;
    sea_axi_item item;
    sea_axi_item store;
    sea_axi_item lookup;
    bit applied;
    string what;
    what = $sformatf("set 0x%0x %s error, lookup %0d cycles from the grant", set,
                     double_bit ? "first-copy double" : "single", offset);
    for (int unsigned w = 0; w < sea_tb_cfg::ways; w++) begin
      lines.push_back(set_line(set, w));
    end
    target = set_line(set, sea_tb_cfg::ways);
    foreach (lines[i]) begin
      env.model.init_line(lines[i]);
      touch(lines[i]);
      load_line(0, lines[i], item);
    end
    env.model.init_line(target);
    touch(target);
    env.wait_cycles(8);
    clear_error_log();
    error_counts(ce_before, ue_before);
    poison_before = poison_beats;

    // the next tag write of the bank takes the error: the store miss's own, or its fill's
    inject(1'b0, double_bit, 1'b0, 2, 4, 0, 0);
    since = longint'(sea_tb_report::cycle);
    store = line_write(target, random_line());
    env.masters[0].post(store);
    applied_at = -1;
    fork
      begin
        wait_injected(applied, 600);
        applied_at = longint'(sea_tb_report::cycle);
      end
      begin
        wait_request(target, since, 400, sent);
        void'(sea_tb_report::check(sent >= 0, "test", $sformatf(
                                   "%s: no link request for line 0x%0h", what, target)));
        while (sent >= 0 && longint'(sea_tb_report::cycle) < sent + 160 + offset) begin
          @(posedge env.ctrl.clk);
        end
        lookup = env.load_item({lines[sea_tb_cfg::ways-1], 6'd0}, 2);
        env.masters[0].post(lookup);
      end
    join
    void'(sea_tb_report::check(applied, "test", $sformatf("%s: tag injection never applied",
                                                            what)));
    if (applied_at >= 0 && applied_at < sent + 150) begin
      early_injections++;
    end
    store.wait_done();
    lookup.wait_done();
    env.quiesce();
    env.wait_cycles(8);

    // the installed line stays: a load finds it with no second request, no writeback, no poison
    load_line(0, target, item);
    void'(sea_tb_report::check(
        env.watch.count_requests(
            target, since
        ) == 1,
        "test",
        $sformatf(
            "%s: %0d link requests for line 0x%0h, installed once and still held",
            what,
            env.watch.count_requests(
                target, since
            ),
            target)
    ));
    foreach (env.watch.requests[r]) begin
      if (env.watch.requests[r].cycle >= since &&
          env.watch.requests[r].op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN}) begin
        wrong_writebacks++;
        sea_tb_report::error("test", $sformatf(
                             "%s: %s of line 0x%0h at cycle %0d with only clean lines evicted",
                             what,
                             d2h_req_name(env.watch.requests[r].op),
                             env.watch.requests[r].line,
                             env.watch.requests[r].cycle
                             ));
      end
    end
    void'(sea_tb_report::check(
        poison_beats == poison_before,
        "test",
        $sformatf(
            "%s: %0d poisoned data beats on d2h DATA, the last of %s",
            what,
            poison_beats - poison_before,
            poison_seen)
    ));

    // at most the one error logged, and none left on a second pass
    foreach (lines[i]) begin
      load_line(0, lines[i], item);
    end
    env.wait_cycles(8);
    error_counts(ce_after, ue_after);
    void'(sea_tb_report::check(
        counter_delta(
            ce_after, ce_before
        ) <= 1 && ue_after == ue_before,
        "test",
        $sformatf(
            "%s: ERR_CE_COUNT +%0d ERR_UE_COUNT +%0d for one injected error",
            what,
            counter_delta(
                ce_after, ce_before
            ),
            counter_delta(
                ue_after, ue_before
            ))
    ));
    load_line(0, target, item);
    foreach (lines[i]) begin
      load_line(0, lines[i], item);
    end
    env.wait_cycles(8);
    error_counts(ce_final, ue_final);
    void'(sea_tb_report::check(
        ce_final == ce_after && ue_final == ue_before,
        "test",
        $sformatf(
            "%s: reading the set back again logged %0d more correctable and %0d uncorrectable errors",
            what,
            counter_delta(
                ce_final, ce_after
            ),
            counter_delta(
                ue_final, ue_before
            ))
    ));
  endtask

  virtual task body();
    int unsigned set;
    fork
      watch_poison();
    join_none
    set = 3;
    for (int offset = -12; offset <= 8; offset++) begin
      fill_case(set, offset, 1'b0);
      set = (set + 1) % sea_tb_cfg::sets();
      fill_case(set, offset, 1'b1);
      set = (set + 1) % sea_tb_cfg::sets();
    end
    figure("tag_ce_fill_early_injections", real'(early_injections), "cases");
    env.final_readback(touched);
  endtask
endclass

// a single-bit tag error in every way of one set, a different code bit in each, then a snoop of
// a line of that set: the answer comes within the snoop bound and the log counts every error
class sea_test_dir_tag_ce_all_ways extends sea_test_dir_tag_ce_pair;
  int unsigned worst_latency;

  function new(sea_tb_env env);
    super.new(env);
  endfunction

  // every miss is sent before the first grant comes back
  virtual function void configure();
    super.configure();
    env.host.home.latency = 60 * sea_tb_cfg::ways + 300;
  endfunction

  task all_ways_case(int unsigned set, int unsigned target, bit shared_snoop);
    logic [LINE_ADDR_W-1:0] lines[$];
    sea_axi_item items[$];
    sea_axi_item item;
    logic [31:0] ce_before;
    logic [31:0] ue_before;
    logic [31:0] ce_after;
    logic [31:0] ue_after;
    logic [31:0] status;
    logic [31:0] type_value;
    longint since;
    longint seen;
    longint trigger;
    longint latency;
    int snoop;
    string what;
    what = $sformatf("set 0x%0x, errors in all %0d ways, %s of way %0d", set, sea_tb_cfg::ways,
                     shared_snoop ? "SnpShared" : "SnpInv", target);
    for (int unsigned w = 0; w < sea_tb_cfg::ways; w++) begin
      lines.push_back(set_line(set, w));
      env.model.init_line(lines[w]);
      touch(lines[w]);
    end
    clear_error_log();
    error_counts(ce_before, ue_before);

    // one load miss a line, all sent before any grant, then one injection for each install
    since = longint'(sea_tb_report::cycle);
    foreach (lines[w]) begin
      item = env.load_item({lines[w], 6'd0}, 2);
      items.push_back(item);
      env.masters[w%env.ports].post(item);
      wait_request(lines[w], since, 400, seen);
      void'(sea_tb_report::check(seen >= 0, "test", $sformatf(
                                 "%s: no link request for line 0x%0h", what, lines[w])));
      env.wait_cycles(60);
    end
    foreach (lines[w]) begin
      arm_tag((w + set) % 30 + 12, 1'b0, 0, $sformatf("%s fill %0d", what, w));
    end
    foreach (items[w]) items[w].wait_done();
    env.quiesce();
    env.wait_cycles(8);

    // a snoop of one line of the set, with no other traffic
    trigger = longint'(sea_tb_report::cycle);
    env.host.peer.start(lines[target], shared_snoop ? PEER_LOAD : PEER_STORE);
    env.quiesce();
    env.wait_cycles(8);
    snoop = -1;
    foreach (env.watch.snoops[i]) begin
      if (env.watch.snoops[i].line == lines[target] && env.watch.snoops[i].arrival >= trigger &&
          snoop < 0) begin
        snoop = i;
      end
    end
    latency = snoop < 0 ? -1 : env.watch.snoops[snoop].answered - env.watch.snoops[snoop].arrival;
    if (latency > longint'(worst_latency)) worst_latency = 32'(latency);
    void'(sea_tb_report::check(
        snoop >= 0 && env.watch.snoops[snoop].answered >= 0
        && latency <= longint'(SNOOP_BOUND_CYCLES),
        "test",
        $sformatf(
            "%s: snoop of line 0x%0h answered after %0d cycles, bound %0d",
            what,
            lines[target],
            latency,
            SNOOP_BOUND_CYCLES)
    ));

    // every error counted once, the record filled by one and OVERFLOW set by the others
    error_counts(ce_after, ue_after);
    env.apb.read_ok(REG_ERR_STATUS, status);
    env.apb.read_ok(REG_ERR_TYPE, type_value);
    void'(sea_tb_report::check(
        counter_delta(ce_after, ce_before) == sea_tb_cfg::ways && ue_after == ue_before,
        "test",
        $sformatf(
            "%s: ERR_CE_COUNT +%0d ERR_UE_COUNT +%0d for %0d single-bit tag errors",
            what,
            counter_delta(ce_after, ce_before),
            counter_delta(ue_after, ue_before),
            sea_tb_cfg::ways)
    ));
    void'(sea_tb_report::check(
        status[2:0] == 3'b011 && type_value[3:0] == ERR_TAG_CE,
        "test",
        $sformatf(
            "%s: ERR_STATUS 0x%0h ERR_TYPE %0d, expected VALID and OVERFLOW with TAG_CE",
            what,
            status,
            type_value[3:0])
    ));

    // nothing left in the set
    foreach (lines[w]) begin
      load_line(port_of(w), lines[w], item);
    end
    env.wait_cycles(8);
    error_counts(ce_after, ue_after);
    void'(sea_tb_report::check(
        counter_delta(ce_after, ce_before) == sea_tb_cfg::ways && ue_after == ue_before,
        "test",
        $sformatf(
            "%s: reading the set back logged %0d more errors",
            what,
            counter_delta(ce_after, ce_before) + counter_delta(ue_after, ue_before)
            - sea_tb_cfg::ways)
    ));
  endtask

  virtual task body();
    fork
      watch_poison();
    join_none
    all_ways_case(60, 0, 1'b1);
    all_ways_case(61, sea_tb_cfg::ways - 1, 1'b0);
    figure("tag_ce_all_ways_snoop_latency", real'(worst_latency), "cycles");
    env.final_readback(touched);
  endtask
endclass
