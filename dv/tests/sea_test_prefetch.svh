`include "sea_pf_scoreboard.svh"

typedef struct {
  int unsigned            stream;
  bit                     tree;
  int unsigned            depth;
  logic [LINE_ADDR_W-1:0] nodes[$];
  int                     left[$];
  int                     right[$];
} pf_structure_t;

// prefetch controls, counters, hints and linked structures in home memory
virtual class sea_test_prefetch_base extends sea_test_base;
  sea_pf_scoreboard scoreboard;
  bit used_lines[logic [LINE_ADDR_W-1:0]];
  // 64 MiB of scattered nodes, inside the host window
  logic [LINE_ADDR_W-1:0] region_base = LINE_ADDR_W'(48'h8000_0000 >> LINE_OFF_W);
  int unsigned region_lines = 1 << 20;

  function new(sea_tb_env env);
    super.new(env);
    scoreboard = new(env.watch);
  endfunction

  task set_pf_ctrl(bit stride_en, bit walk_en, int unsigned reserve = 4, int unsigned timeout = 64);
    logic [31:0] value;
    value = '0;
    value[0] = stride_en;
    value[1] = walk_en;
    // a reserve of every MSHR in a bank would refuse every prefetch at the small corners
    if (reserve >= sea_tb_cfg::mshrs / sea_tb_cfg::banks) begin
      reserve = sea_tb_cfg::mshrs / sea_tb_cfg::banks - 1;
    end
    value[11:4] = 8'(reserve);
    value[23:16] = 8'(timeout);
    env.apb.write_ok(REG_PF_CTRL, value);
  endtask

  task clear_counters();
    env.apb.write_ok(REG_CNT_CTRL, 32'h1);
    scoreboard.clear(longint'(sea_tb_report::cycle) + 2);
  endtask

  task read_counter(logic [APB_ADDR_W-1:0] offset, output longint value);
    logic [31:0] data;
    env.apb.read_ok(offset, data);
    value = longint'(data);
  endtask

  // a line of the region no structure uses yet
  function logic [LINE_ADDR_W-1:0] scattered_line();
    logic [LINE_ADDR_W-1:0] line;
    do begin
      line = region_base + LINE_ADDR_W'($urandom_range(region_lines - 1));
    end while (used_lines.exists(
        line
    ));
    used_lines[line] = 1'b1;
    return line;
  endfunction

  function logic [63:0] pointer_of(logic [LINE_ADDR_W-1:0] line);
    return 64'({line, 6'd0});
  endfunction

  // node line: pointers at bytes 0 and 8, a payload after them
  task write_node(logic [LINE_ADDR_W-1:0] line, logic [63:0] first, logic [63:0] second);
    line_data_t data;
    data = line_data_t'(random_line());
    data[63:0] = first;
    data[127:64] = second;
    env.host.home.write_memory(line_t'(line), data, 1'b0);
  endtask

  function pf_structure_t make_list(int unsigned stream, int unsigned length);
    pf_structure_t s;
    s.stream = stream;
    s.tree   = 1'b0;
    s.depth  = length;
    for (int unsigned i = 0; i < length; i++) begin
      s.nodes.push_back(scattered_line());
      s.left.push_back(i + 1 < length ? int'(i + 1) : -1);
      s.right.push_back(-1);
    end
    return s;
  endfunction

  // full binary tree with levels 0 to depth-1, children of node i at 2i+1 and 2i+2
  function pf_structure_t make_tree(int unsigned stream, int unsigned depth);
    pf_structure_t s;
    int unsigned   count = (1 << depth) - 1;
    s.stream = stream;
    s.tree   = 1'b1;
    s.depth  = depth;
    for (int unsigned i = 0; i < count; i++) begin
      s.nodes.push_back(scattered_line());
      s.left.push_back(2 * i + 1 < count ? int'(2 * i + 1) : -1);
      s.right.push_back(2 * i + 2 < count ? int'(2 * i + 2) : -1);
    end
    return s;
  endfunction

  task store_structure(pf_structure_t s);
    foreach (s.nodes[i]) begin
      logic [63:0] first;
      logic [63:0] second;
      first  = s.left[i] >= 0 ? pointer_of(s.nodes[s.left[i]]) : 64'd0;
      second = s.right[i] >= 0 ? pointer_of(s.nodes[s.right[i]]) : 64'd0;
      write_node(s.nodes[i], first, second);
    end
  endtask

  // depth-first order, root first
  function void dfs_order(pf_structure_t s, int node, ref int order[$]);
    if (node < 0) return;
    order.push_back(node);
    dfs_order(s, s.left[node], order);
    dfs_order(s, s.right[node], order);
  endfunction

  function sea_axi_item hint_item(logic [63:0] base, logic [15:0] offsets[$], int unsigned depth,
                                  int unsigned stream, logic [63:0] fourth = '0);
    sea_axi_item item;
    logic [AXI_DATA_W-1:0] data;
    item = new();
    item.kind = AXI_HINT;
    item.opcode = WOP_HINT;
    item.addr = '0;
    item.len = 8'd0;
    item.size = 3'd5;
    item.burst = 2'(AXI_BURST_INCR);
    item.stream = STREAM_ID_W'(stream);
    data = '0;
    data[63:0] = base;
    foreach (offsets[i]) data[64+16*i+:16] = offsets[i];
    data[130:128] = 3'(offsets.size());
    data[139:136] = 4'(depth);
    data[255:192] = fourth;
    item.wdata.push_back(data);
    item.wstrb.push_back('1);
    return item;
  endfunction

  task hint_structure(int unsigned port, pf_structure_t s);
    logic [15:0] offsets[$];
    sea_axi_item item;
    offsets.push_back(16'd0);
    if (s.tree) offsets.push_back(16'd8);
    item = hint_item(pointer_of(s.nodes[0]), offsets, 15, s.stream);
    env.run_item(port, item);
    void'(sea_tb_report::check(
        item.bresp == 2'(RESP_OKAY),
        "test",
        $sformatf(
            "hint on port %0d answered %0d", port, item.bresp)
    ));
  endtask

  // one node load with the structure's stream ID, recorded for the scoreboard
  task load_node(int unsigned port, logic [LINE_ADDR_W-1:0] line, int unsigned stream,
                 output sea_axi_item item);
    if (touched.size() < 64) touch(line);
    item = env.load_item({line, 6'd0}, 2);
    item.stream = STREAM_ID_W'(stream);
    env.run_item(port, item);
    scoreboard.demand(item);
  endtask

  // the link reads of a line since a cycle that no demand access explains
  function int unsigned unexplained_reads(logic [LINE_ADDR_W-1:0] line, longint since);
    int unsigned count = 0;
    scoreboard.count();
    foreach (scoreboard.prefetches[p]) begin
      if (scoreboard.prefetches[p].line == line && scoreboard.prefetches[p].sent >= since) count++;
    end
    return count;
  endfunction

  function int unsigned link_reads(logic [LINE_ADDR_W-1:0] line, longint since);
    int unsigned count = 0;
    foreach (env.watch.requests[r]) begin
      if (env.watch.requests[r].line == line && env.watch.requests[r].cycle >= since &&
          env.watch.requests[r].op inside {DREQ_RD_SHARED, DREQ_RD_OWN}) begin
        count++;
      end
    end
    return count;
  endfunction
endclass

// the acceptance workload: hinted lists and tree traversals over scattered 64-byte nodes
class sea_test_perf_prefetch extends sea_test_prefetch_base;
  int unsigned structures = 6;
  real coverage_target = 0.5;
  real accuracy_target = 0.7;
  int unsigned work_cycles = 48;
  int unsigned ahead = 3;
  pf_structure_t plan[int unsigned][$];
  int unsigned engines_done;

  function new(sea_tb_env env);
    super.new(env);
    budget = 2000000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 160;
    foreach (env.masters[p]) begin
      env.masters[p].rready_pct = 100;
      env.masters[p].bready_pct = 100;
    end
    // about the same number of nodes at every corner
    if (env.ports > 4) structures = 3;
    if (env.ports == 1) structures = 12;
    void'($value$plusargs("PF_STRUCTURES=%d", structures));
  endfunction

  // one engine: hint three structures ahead, then walk each in order with work per node
  task engine(int unsigned port);
    for (int unsigned k = 0; k < ahead && k < plan[port].size(); k++) begin
      hint_structure(port, plan[port][k]);
    end
    foreach (plan[port][k]) begin
      int order[$];
      if (k + ahead < plan[port].size()) hint_structure(port, plan[port][k+ahead]);
      if (plan[port][k].tree) dfs_order(plan[port][k], 0, order);
      else for (int i = 0; i < plan[port][k].nodes.size(); i++) order.push_back(i);
      foreach (order[i]) begin
        sea_axi_item item;
        load_node(port, plan[port][k].nodes[order[i]], plan[port][k].stream, item);
        env.wait_cycles(work_cycles);
      end
      sea_tb_report::info("perf_prefetch", $sformatf(
                          "port %0d: structure %0d of %0d done", port, k + 1, plan[port].size()));
    end
  endtask

  virtual task body();
    longint counter[string];
    real coverage;
    real accuracy;
    real sb_coverage;
    real sb_accuracy;
    longint shift;
    int unsigned nodes = 0;

    // the workload, stored before any access
    for (int unsigned p = 0; p < env.ports; p++) begin
      for (int unsigned k = 0; k < structures; k++) begin
        pf_structure_t s;
        int unsigned   stream = (p * 16 + k % 16) % 64;
        if ($urandom_range(1) == 0) s = make_list(stream, $urandom_range(8, 64));
        else s = make_tree(stream, $urandom_range(5, 8));
        store_structure(s);
        nodes += s.nodes.size();
        plan[p].push_back(s);
      end
    end
    sea_tb_report::info(
        "perf_prefetch", $sformatf(
        "%0d structures, %0d nodes on %0d ports", structures * env.ports, nodes, env.ports));

    // the longest idle timeout, because a structure is hinted well before its first use
    set_pf_ctrl(1'b1, 1'b1, 4, 255);
    clear_counters();
    engines_done = 0;
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        begin
          engine(port);
          engines_done++;
        end
      join_none
    end
    // the environment's own processes are children of this one too, so no wait fork
    while (engines_done < env.ports) env.wait_cycles(100);
    env.wait_ports_idle();
    env.wait_cycles(400);

    read_counter(REG_CNT_PF_ISSUED, counter["issued"]);
    read_counter(REG_CNT_PF_USED, counter["used"]);
    read_counter(REG_CNT_PF_LATE, counter["late"]);
    read_counter(REG_CNT_PF_UNUSED, counter["unused"]);
    read_counter(REG_CNT_DEMAND_MISS, counter["demand_miss"]);
    read_counter(REG_CNT_PF_DROPPED, counter["dropped"]);
    read_counter(REG_CNT_LAT_HIDDEN, counter["hidden"]);
    scoreboard.margin = 8;
    scoreboard.count();
    sea_tb_report::info("perf_prefetch", $sformatf(
                        "counters: issued %0d used %0d late %0d unused %0d demand misses %0d dropped %0d hidden %0d",
                        counter["issued"],
                        counter["used"],
                        counter["late"],
                        counter["unused"],
                        counter["demand_miss"],
                        counter["dropped"],
                        counter["hidden"]
                        ));
    sea_tb_report::info("perf_prefetch", {"scoreboard: ", scoreboard.summary()});

    // the dissertation's metrics from the counters
    coverage = real'(counter["used"]) /
        real'(counter["demand_miss"] + counter["used"] + counter["late"] > 0 ?
              counter["demand_miss"] + counter["used"] + counter["late"] : 1);
    accuracy = real'(counter["used"] + counter["late"]) /
        real'(counter["issued"] > 0 ? counter["issued"] : 1);
    sb_coverage = real'(scoreboard.used) /
        real'(scoreboard.demand_misses + scoreboard.used + scoreboard.late > 0 ?
              scoreboard.demand_misses + scoreboard.used + scoreboard.late : 1);
    sb_accuracy = real'(scoreboard.used + scoreboard.late) /
        real'(scoreboard.issued > 0 ? scoreboard.issued : 1);
    figure("perf_prefetch coverage", coverage * 100.0, "%");
    figure("perf_prefetch accuracy", accuracy * 100.0, "%");
    figure("perf_prefetch scoreboard_coverage", sb_coverage * 100.0, "%");
    figure("perf_prefetch scoreboard_accuracy", sb_accuracy * 100.0, "%");

    // the counters against the scoreboard's own count. a demand accepted within the margin
    // before a read of its line may have reached the bank after the prefetch that sent it, so
    // each such read may be a late prefetch in the counters and a demand miss in the scoreboard
    shift = counter["issued"] - longint'(scoreboard.issued);
    void'(sea_tb_report::check(
        shift >= 0 && shift <= longint'(scoreboard.near_issue),
        "perf_prefetch",
        $sformatf(
            "CNT_PF_ISSUED %0d, scoreboard %0d (%0d demand misses near their issue)",
            counter["issued"],
            scoreboard.issued,
            scoreboard.near_issue)
    ));
    void'(sea_tb_report::check(
        counter["used"] + counter["late"] == longint'(scoreboard.used + scoreboard.late) + shift,
        "perf_prefetch",
        $sformatf(
            "CNT_PF_USED + CNT_PF_LATE %0d, scoreboard %0d, %0d counted as late prefetches",
            counter["used"] + counter["late"],
            scoreboard.used + scoreboard.late,
            shift)
    ));
    void'(sea_tb_report::check(
        counter["used"] == longint'(scoreboard.used) ||
        (counter["used"] - longint'(scoreboard.used) <= longint'(scoreboard.near_grant) &&
         longint'(scoreboard.used) - counter["used"] <= longint'(scoreboard.near_grant)),
        "perf_prefetch",
        $sformatf(
            "CNT_PF_USED %0d, scoreboard %0d (%0d near the grant)",
            counter["used"],
            scoreboard.used,
            scoreboard.near_grant)
    ));
    void'(sea_tb_report::check(
        counter["demand_miss"] == longint'(scoreboard.demand_misses) - shift,
        "perf_prefetch",
        $sformatf(
            "CNT_DEMAND_MISS %0d, scoreboard %0d, %0d counted as late prefetches",
            counter["demand_miss"],
            scoreboard.demand_misses,
            shift)
    ));

    // the targets, at every corner
    void'(sea_tb_report::check(
        coverage >= coverage_target,
        "perf_prefetch",
        $sformatf("coverage %0.1f%%, target %0.0f%%", coverage * 100.0, coverage_target * 100.0)
    ));
    void'(sea_tb_report::check(
        accuracy >= accuracy_target,
        "perf_prefetch",
        $sformatf("accuracy %0.1f%%, target %0.0f%%", accuracy * 100.0, accuracy_target * 100.0)
    ));
    env.final_readback(touched);
  endtask
endclass

// the random suite with both prefetchers on and hints over the pool
class sea_test_rnd_coherence_pf extends sea_test_rnd_coherence;
  bit hinting;
  int unsigned hints_sent;

  function new(sea_tb_env env);
    super.new(env);
  endfunction

  task hints();
    while (hinting) begin
      sea_axi_item item;
      logic [AXI_DATA_W-1:0] data;
      logic [LINE_ADDR_W-1:0] line;
      env.wait_cycles($urandom_range(100, 300));
      if (!hinting) break;
      // every other node lies outside the pool, so a walker probe misses and prefetches even
      // when the pool is all cached and its pointer words lead outside the map
      if (hints_sent % 2 == 0) begin
        line = traffic.lines[$urandom_range(traffic.lines.size()-1)];
      end else begin
        line = env.contiguous_line($urandom_range(16, 79));
      end
      item = new();
      item.kind = AXI_HINT;
      item.opcode = WOP_HINT;
      item.size = 3'd5;
      item.len = 8'd0;
      item.burst = 2'(AXI_BURST_INCR);
      item.stream = STREAM_ID_W'($urandom_range(63));
      data = '0;
      data[63:0] = 64'({line, 6'd0});
      for (int i = 0; i < 4; i++) data[64+16*i+:16] = 16'(8 * $urandom_range(7));
      data[130:128] = 3'($urandom_range(1, 4));
      data[139:136] = 4'($urandom_range(1, 4));
      item.wdata.push_back(data);
      item.wstrb.push_back('1);
      env.run_item($urandom_range(env.ports - 1), item);
      void'(sea_tb_report::check(
          item.bresp == 2'(RESP_OKAY),
          "rnd_coherence_pf",
          $sformatf(
              "hint answered %0d", item.bresp)
      ));
      hints_sent++;
    end
  endtask

  virtual task body();
    logic [31:0] value;
    logic [31:0] issued;
    value = 32'h0040_0043;
    if (sea_tb_cfg::mshrs / sea_tb_cfg::banks <= 4) begin
      value[11:4] = 8'(sea_tb_cfg::mshrs / sea_tb_cfg::banks - 1);
    end
    env.apb.write_ok(REG_PF_CTRL, value);
    build_pool();
    share_pool();
    hinting = 1'b1;
    fork
      hints();
    join_none
    traffic.run(operations * 4 / (env.ports > 4 ? env.ports : 4));
    hinting = 1'b0;
    env.wait_cycles(400);
    env.final_readback(touched);
    env.apb.read_ok(REG_CNT_PF_ISSUED, issued);
    sea_tb_report::info("rnd_coherence_pf", $sformatf(
                        "%0d hints, CNT_PF_ISSUED %0d", hints_sent, issued));
    void'(sea_tb_report::check(
        env.model.loads_checked > operations / 4 && env.counts.snoops > 0 && issued > 0,
        "rnd_coherence_pf",
        $sformatf(
            "thin run: %0d loads, %0d snoops, %0d prefetches",
            env.model.loads_checked,
            env.counts.snoops,
            issued)
    ));
  endtask
endclass

// hint answers: OKAY queued or dropped, SLVERR malformed, descriptor drops counted
class sea_test_dir_hints extends sea_test_prefetch_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  task expect_hint(sea_axi_item item, axi_resp_e code, string what);
    env.run_item(0, item);
    void'(sea_tb_report::check(
        item.bresp == 2'(code),
        "dir_hints",
        $sformatf(
            "%s: BRESP %0d, expected %0d", what, item.bresp, code)
    ));
    void'(sea_tb_report::check(
        item.rdata.size() == 0,
        "dir_hints",
        $sformatf(
            "%s: %0d R beats for a hint", what, item.rdata.size())
    ));
  endtask

  virtual task body();
    logic [15:0] one[$];
    logic [15:0] none[$];
    logic [15:0] five[$];
    logic [15:0] odd[$];
    logic [LINE_ADDR_W-1:0] line;
    longint dropped_before;
    longint dropped_after;
    longint since;
    sea_axi_item item;
    one  = '{16'd0};
    five = '{16'd0, 16'd8, 16'd16, 16'd24, 16'd32};
    odd  = '{16'd4};
    line = scattered_line();
    write_node(line, 64'd0, 64'd0);
    env.model.init_line(line);
    touch(line);

    // walkers off: queued or dropped, OKAY, nothing fetched and nothing counted
    set_pf_ctrl(1'b0, 1'b0);
    clear_counters();
    since = longint'(sea_tb_report::cycle);
    expect_hint(hint_item(pointer_of(line), one, 2, 3), RESP_OKAY, "walkers off");
    expect_hint(hint_item(pointer_of(line), none, 2, 3), RESP_OKAY, "no offsets, walkers off");
    env.wait_cycles(300);
    read_counter(REG_CNT_PF_DROPPED, dropped_after);
    void'(sea_tb_report::check(
        dropped_after == 0,
        "dir_hints",
        $sformatf(
            "%0d drops counted with the walkers off", dropped_after)
    ));
    void'(sea_tb_report::check(
        link_reads(line, since) == 0, "dir_hints", $sformatf("node base read with the walkers off")
    ));

    // malformed hints get SLVERR whatever the walker enable
    item = hint_item(pointer_of(line), one, 2, 3);
    item.len = 8'd1;
    item.wdata.push_back(random_beat());
    item.wstrb.push_back('1);
    expect_hint(item, RESP_SLVERR, "two-beat hint");
    item = hint_item(pointer_of(line), one, 2, 3);
    item.size = 3'd4;
    expect_hint(item, RESP_SLVERR, "16-byte hint");
    item = hint_item(pointer_of(line), one, 2, 3);
    item.burst = 2'(AXI_BURST_WRAP);
    item.len = 8'd1;
    item.wdata.push_back(random_beat());
    item.wstrb.push_back('1);
    expect_hint(item, RESP_SLVERR, "WRAP hint");

    // walkers on: out-of-range descriptors are OKAY, dropped and counted
    set_pf_ctrl(1'b0, 1'b1);
    read_counter(REG_CNT_PF_DROPPED, dropped_before);
    expect_hint(hint_item(pointer_of(line), none, 2, 3), RESP_OKAY, "no offsets");
    expect_hint(hint_item(pointer_of(line), five, 2, 3), RESP_OKAY, "five offsets");
    expect_hint(hint_item(pointer_of(line), one, 0, 3), RESP_OKAY, "depth zero");
    expect_hint(hint_item(pointer_of(line), odd, 2, 3), RESP_OKAY, "offset not a multiple of 8");
    expect_hint(hint_item(64'h0001_0000_0000_0000 | pointer_of(line), one, 2, 3), RESP_OKAY,
                "base above bit 47");
    expect_hint(hint_item(pointer_of(line), one, 2, 3, 64'h1), RESP_OKAY, "non-zero fourth word");
    env.wait_cycles(20);
    read_counter(REG_CNT_PF_DROPPED, dropped_after);
    void'(sea_tb_report::check(
        dropped_after - dropped_before == 6,
        "dir_hints",
        $sformatf(
            "six bad descriptors counted %0d drops", dropped_after - dropped_before)
    ));

    // a good hint is walked: its node base is read
    since = longint'(sea_tb_report::cycle);
    expect_hint(hint_item(pointer_of(line), one, 2, 3), RESP_OKAY, "good hint");
    env.wait_cycles(400);
    void'(sea_tb_report::check(
        link_reads(
            line, since
        ) == 1,
        "dir_hints",
        $sformatf(
            "node base of a good hint read %0d times", link_reads(line, since))
    ));

    // a burst of hints from every port overflows the four-entry queue: all OKAY
    read_counter(REG_CNT_PF_DROPPED, dropped_before);
    begin
      sea_axi_item items[$];
      for (int unsigned i = 0; i < 24; i++) begin
        logic [LINE_ADDR_W-1:0] node;
        node = scattered_line();
        write_node(node, 64'd0, 64'd0);
        items.push_back(hint_item(pointer_of(node), one, 15, 10 + i));
        env.masters[i%env.ports].post(items[i]);
      end
      foreach (items[i]) begin
        items[i].wait_done();
        void'(sea_tb_report::check(
            items[i].bresp == 2'(RESP_OKAY),
            "dir_hints",
            $sformatf(
                "hint %0d of the burst answered %0d", i, items[i].bresp)
        ));
      end
    end
    env.wait_cycles(20);
    read_counter(REG_CNT_PF_DROPPED, dropped_after);
    sea_tb_report::info("dir_hints", $sformatf(
                        "burst of 24 hints: %0d dropped", dropped_after - dropped_before));
    void'(sea_tb_report::check(
        dropped_after <= dropped_before + 24,
        "dir_hints",
        $sformatf(
            "%0d drops for 24 hints", dropped_after - dropped_before)
    ));
    env.wait_cycles(2000);
    env.final_readback(touched);
  endtask
endclass

// stride streams train engines that prefetch ahead; STRIDE_EN off stops them
class sea_test_dir_stride_engine extends sea_test_prefetch_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 600000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 160;
  endfunction

  // loads along a stride; returns how many found their line already fetched
  task stream(int unsigned port, int unsigned id, logic [LINE_ADDR_W-1:0] base, int stride,
              int unsigned count, int unsigned gap, output int unsigned covered);
    covered = 0;
    for (int unsigned k = 0; k < count; k++) begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      longint start;
      line  = base + LINE_ADDR_W'(longint'(k) * stride);
      start = longint'(sea_tb_report::cycle);
      load_node(port, line, id, item);
      if (link_reads(line, start) == 0) covered++;
      env.wait_cycles(gap);
    end
  endtask

  virtual task body();
    int unsigned covered;
    int unsigned covered_b;
    logic [LINE_ADDR_W-1:0] base_a;
    logic [LINE_ADDR_W-1:0] base_b;
    longint used;
    longint late;
    longint issued;
    longint since;
    base_a = region_base + LINE_ADDR_W'(20'h1_0000);
    base_b = region_base + LINE_ADDR_W'(20'h8_0000);
    set_pf_ctrl(1'b1, 1'b0);
    clear_counters();

    // one stream of stride 3 lines: after training, most loads find their line fetched
    stream(0, 5, base_a, 3, 40, 200, covered);
    sea_tb_report::info("dir_stride_engine", $sformatf("stream A: %0d of 40 covered", covered));
    void'(sea_tb_report::check(
        covered >= 30,
        "dir_stride_engine",
        $sformatf(
            "stride 3 stream: %0d of 40 loads found their line fetched", covered)
    ));

    // two streams at once on different ports, one descending
    fork
      stream(0, 6, base_a + LINE_ADDR_W'(20'h1000), 2, 40, 150, covered);
      stream(env.ports - 1, 7, base_b, -5, 40, 150, covered_b);
    join
    sea_tb_report::info("dir_stride_engine", $sformatf(
                        "streams B and C: %0d and %0d covered", covered, covered_b));
    // two streams share the banks, so with few MSHRs the reserve refuses more of their prefetches
    void'(sea_tb_report::check(
        covered >= 20 && covered_b >= 20,
        "dir_stride_engine",
        $sformatf(
            "two streams: %0d and %0d of 40 covered", covered, covered_b)
    ));
    read_counter(REG_CNT_PF_USED, used);
    read_counter(REG_CNT_PF_LATE, late);
    read_counter(REG_CNT_PF_ISSUED, issued);
    scoreboard.margin = 8;
    scoreboard.count();
    sea_tb_report::info("dir_stride_engine", $sformatf(
                        "counters: issued %0d used %0d late %0d; scoreboard: %s", issued, used,
                        late, scoreboard.summary()));
    // a load 150 cycles after the last one meets its prefetch in flight, so it counts late
    void'(sea_tb_report::check(used + late >= 70, "dir_stride_engine", $sformatf(
                               "CNT_PF_USED %0d and CNT_PF_LATE %0d after three trained streams",
                               used, late)));
    void'(sea_tb_report::check(
        issued == longint'(scoreboard.issued) &&
        used + late == longint'(scoreboard.used + scoreboard.late) &&
        used - longint'(scoreboard.used) <= longint'(scoreboard.near_grant) &&
        longint'(scoreboard.used) - used <= longint'(scoreboard.near_grant), "dir_stride_engine", $sformatf(
        "counters issued %0d used %0d late %0d against the scoreboard's %0d %0d %0d", issued, used,
        late, scoreboard.issued, scoreboard.used, scoreboard.late)));

    // STRIDE_EN off: the same kind of stream fetches nothing ahead
    set_pf_ctrl(1'b0, 1'b0);
    since = longint'(sea_tb_report::cycle);
    stream(0, 8, base_a + LINE_ADDR_W'(20'h2000), 3, 30, 150, covered);
    scoreboard.count();
    begin
      int unsigned late_prefetches = 0;
      foreach (scoreboard.prefetches[p]) begin
        if (scoreboard.prefetches[p].sent > since) late_prefetches++;
      end
      void'(sea_tb_report::check(
          late_prefetches == 0 && covered == 0,
          "dir_stride_engine",
          $sformatf(
              "STRIDE_EN off: %0d prefetches, %0d loads covered", late_prefetches, covered)
      ));
    end
    env.final_readback(touched);
  endtask
endclass

// walker stops: null and unmapped pointers, depth, idle timeout, a new hint for the stream
class sea_test_dir_walker_bounds extends sea_test_prefetch_base;
  logic [15:0] next_only[$];

  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 160;
  endfunction

  function int unsigned reads_of(pf_structure_t s, int first, int last, longint since);
    int unsigned count = 0;
    for (int i = first; i <= last && i < s.nodes.size(); i++) begin
      count += unexplained_reads(s.nodes[i], since);
    end
    return count;
  endfunction

  task hint(pf_structure_t s, int unsigned depth);
    sea_axi_item item;
    item = hint_item(pointer_of(s.nodes[0]), next_only, depth, s.stream);
    env.run_item(0, item);
    void'(sea_tb_report::check(
        item.bresp == 2'(RESP_OKAY), "dir_walker_bounds", $sformatf("hint answered %0d", item.bresp)
    ));
  endtask

  virtual task body();
    pf_structure_t s;
    pf_structure_t b;
    longint since;
    longint dropped_before;
    longint dropped_after;
    logic [LINE_ADDR_W-1:0] outside;
    int unsigned count;
    next_only = '{16'd0};
    // the longest idle timeout, so that walks without uses run to their limit
    set_pf_ctrl(1'b0, 1'b1, 4, 255);
    clear_counters();

    // a null pointer ends the walk: exactly the three nodes are read
    s = make_list(1, 3);
    store_structure(s);
    since = longint'(sea_tb_report::cycle);
    hint(s, 15);
    env.wait_cycles(1500);
    count = reads_of(s, 0, 2, since);
    void'(sea_tb_report::check(
        count == 3,
        "dir_walker_bounds",
        $sformatf(
            "three-node list with a null end: %0d node reads", count)
    ));

    // an unmapped pointer ends the walk and is counted as dropped, and is never read
    s = make_list(2, 2);
    store_structure(s);
    outside = LINE_ADDR_W'(48'h7000_0000_0000 >> LINE_OFF_W);
    write_node(s.nodes[1], pointer_of(outside), 64'd0);
    read_counter(REG_CNT_PF_DROPPED, dropped_before);
    since = longint'(sea_tb_report::cycle);
    hint(s, 15);
    env.wait_cycles(1500);
    read_counter(REG_CNT_PF_DROPPED, dropped_after);
    count = reads_of(s, 0, 1, since);
    void'(sea_tb_report::check(
        count == 2 && link_reads(
            outside, since
        ) == 0,
        "dir_walker_bounds",
        $sformatf(
            "unmapped pointer: %0d node reads, %0d reads outside",
            count,
            link_reads(
                outside, since
            ))
    ));
    void'(sea_tb_report::check(
        dropped_after == dropped_before + 1,
        "dir_walker_bounds",
        $sformatf(
            "unmapped pointer: CNT_PF_DROPPED went %0d to %0d", dropped_before, dropped_after)
    ));

    // depth 3 with no use: at most levels 0 to 3 of a twelve-node list
    s = make_list(3, 12);
    store_structure(s);
    since = longint'(sea_tb_report::cycle);
    hint(s, 3);
    env.wait_cycles(2000);
    count = reads_of(s, 0, 11, since);
    void'(sea_tb_report::check(
        count >= 2 && count <= 4 && reads_of(
            s, 4, 11, since
        ) == 0,
        "dir_walker_bounds",
        $sformatf(
            "depth 3 without uses: %0d node reads, %0d beyond level 3",
            count,
            reads_of(
                s, 4, 11, since
            ))
    ));

    // uses move the depth limit on: each use of node k lets the walk reach k + 3
    for (int k = 0; k < 4; k++) begin
      sea_axi_item item;
      load_node(0, s.nodes[k], s.stream, item);
      env.wait_cycles(400);
    end
    count = reads_of(s, 4, 11, since);
    void'(sea_tb_report::check(
        count >= 2 && reads_of(
            s, 8, 11, since
        ) == 0,
        "dir_walker_bounds",
        $sformatf(
            "depth 3 after uses of nodes 0 to 3: %0d reads of nodes 4 to 11, %0d beyond node 7",
            count,
            reads_of(
                s, 8, 11, since
            ))
    ));

    // idle timeout of 64 cycles stops the walk before the first answer returns
    set_pf_ctrl(1'b0, 1'b1, 4, 4);
    s = make_list(4, 12);
    store_structure(s);
    since = longint'(sea_tb_report::cycle);
    hint(s, 15);
    env.wait_cycles(3000);
    count = reads_of(s, 0, 11, since);
    void'(sea_tb_report::check(
        count <= 2,
        "dir_walker_bounds",
        $sformatf(
            "timeout of 64 cycles: %0d of 12 nodes read", count)
    ));
    set_pf_ctrl(1'b0, 1'b1, 4, 255);

    // the same list shape with a timeout of 4,080 cycles is walked to its end
    s = make_list(5, 12);
    store_structure(s);
    since = longint'(sea_tb_report::cycle);
    hint(s, 15);
    env.wait_cycles(3500);
    count = reads_of(s, 0, 11, since);
    void'(sea_tb_report::check(
        count == 12,
        "dir_walker_bounds",
        $sformatf(
            "timeout of 4,080 cycles: %0d of 12 nodes read", count)
    ));

    // a new hint with the same stream ID replaces the walk
    s = make_list(6, 40);
    b = make_list(6, 5);
    store_structure(s);
    store_structure(b);
    hint(s, 2);
    for (int k = 0; k < 4; k++) begin
      sea_axi_item item;
      load_node(0, s.nodes[k], s.stream, item);
      env.wait_cycles(300);
    end
    hint(b, 15);
    since = longint'(sea_tb_report::cycle) + 8;
    for (int k = 4; k < 12; k++) begin
      sea_axi_item item;
      load_node(0, s.nodes[k], s.stream, item);
      env.wait_cycles(300);
    end
    count = reads_of(b, 0, 4, since - 8);
    void'(sea_tb_report::check(
        count == 5, "dir_walker_bounds", $sformatf("replacing hint: %0d of its 5 nodes read", count)
    ));
    count = reads_of(s, 8, 39, since);
    void'(sea_tb_report::check(
        count == 0,
        "dir_walker_bounds",
        $sformatf(
            "replaced walk: %0d reads of nodes 8 on after the new hint", count)
    ));
    env.final_readback(touched);
  endtask
endclass

// a prefetched line granted S with a store merged into its MSHR, then a snoop (DR-11)
class sea_test_dir_prefetch_store_snoop extends sea_test_prefetch_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 300000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 160;
    env.host.home.grant_e_percent = 0;
  endfunction

  virtual task body();
    logic [15:0] next_only[$];
    int unsigned rounds = 6;
    longint late;
    next_only = '{16'd0};
    set_pf_ctrl(1'b0, 1'b1);
    clear_counters();
    for (int unsigned round = 0; round < rounds; round++) begin
      logic [LINE_ADDR_W-1:0] line;
      sea_axi_item hint;
      sea_axi_item store;
      longint since;
      longint seen = -1;
      line = scattered_line();
      write_node(line, 64'd0, 64'd0);
      env.model.init_line(line);
      touch(line);
      since = longint'(sea_tb_report::cycle);
      hint  = hint_item(pointer_of(line), next_only, 1, 20 + round);
      env.run_item(0, hint);

      // the probe's RdShared, then a store that joins its MSHR
      for (int unsigned wait_cycles = 0; wait_cycles < 400 && seen < 0; wait_cycles++) begin
        foreach (env.watch.requests[r]) begin
          if (env.watch.requests[r].line == line && env.watch.requests[r].cycle >= since) begin
            seen = env.watch.requests[r].cycle;
          end
        end
        if (seen < 0) env.wait_cycles(1);
      end
      if (!sea_tb_report::check(
              seen >= 0,
              "dir_prefetch_store_snoop",
              $sformatf(
                  "round %0d: no probe read of the hinted line", round)
          )) begin
        continue;
      end
      store = env.store_item({line, 6'd0}, random_beat());
      store.stream = STREAM_ID_W'(20 + round);
      env.masters[round%env.ports].post(store);

      // the second agent takes the line around the grant, so a snoop meets the unsatisfied store
      env.wait_cycles(140 + 4 * round);
      env.host.peer.start(line_t'(line), (round % 2 == 0) ? PEER_STORE : PEER_LOAD);
      store.wait_done();
      scoreboard.demand(store);
      void'(sea_tb_report::check(
          store.bresp == 2'(RESP_OKAY),
          "dir_prefetch_store_snoop",
          $sformatf(
              "round %0d: store answered %0d", round, store.bresp)
      ));
      env.quiesce();
    end
    read_counter(REG_CNT_PF_LATE, late);
    void'(sea_tb_report::check(
        late >= rounds / 2,
        "dir_prefetch_store_snoop",
        $sformatf(
            "CNT_PF_LATE %0d after %0d stores merged into probe MSHRs", late, rounds)
    ));
    env.final_readback(touched);
  endtask
endclass

// prefetches take an MSHR only while more than the reserve is free, so demand misses always can
class sea_test_dir_prefetch_yield extends sea_test_prefetch_base;
  int unsigned reserve = 1;
  bit running;
  int unsigned finished;

  function new(sea_tb_env env);
    super.new(env);
    budget = 600000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 160;
  endfunction

  // bursts of misses to fresh lines with quiet gaps between them
  task demand_bursts(int unsigned port);
    for (int unsigned burst = 0; burst < 8; burst++) begin
      sea_axi_item items[$];
      for (int unsigned i = 0; i < 8; i++) begin
        sea_axi_item item;
        item = env.load_item({scattered_line(), 6'd0}, 2);
        env.masters[port].post(item);
        items.push_back(item);
      end
      foreach (items[i]) begin
        items[i].wait_done();
        scoreboard.demand(items[i]);
      end
      env.wait_cycles($urandom_range(50, 400));
    end
    finished++;
  endtask

  // a trained stride stream and hinted lists keep asking for prefetches
  task prefetch_sources();
    logic [LINE_ADDR_W-1:0] base;
    base = scattered_line();
    for (int unsigned k = 0; running; k++) begin
      sea_axi_item item;
      if (k % 16 == 0) begin
        pf_structure_t s;
        s = make_list(30 + k / 16 % 8, 10);
        store_structure(s);
        hint_structure(0, s);
      end
      load_node(0, base + LINE_ADDR_W'(2 * k), 2, item);
      env.wait_cycles(60);
    end
  endtask

  virtual task body();
    int unsigned per_bank = sea_tb_cfg::mshrs / sea_tb_cfg::banks;
    int unsigned violations = 0;
    longint issued;
    set_pf_ctrl(1'b1, 1'b1, reserve, 64);
    clear_counters();
    running = 1'b1;
    fork
      prefetch_sources();
    join_none
    finished = 0;
    for (int unsigned p = 1; p < env.ports || p == 1; p++) begin
      automatic int unsigned port = p % env.ports;
      fork
        demand_bursts(port);
      join_none
    end
    while (finished < (env.ports > 1 ? env.ports - 1 : 1)) env.wait_cycles(100);
    env.wait_cycles(3000);
    running = 1'b0;
    env.wait_ports_idle();
    env.wait_cycles(400);

    // at each prefetch read, the bank's other reads on the link leave more than the reserve free
    scoreboard.count();
    foreach (scoreboard.prefetches[p]) begin
      int unsigned busy = 0;
      int unsigned bank = scoreboard.prefetches[p].tag.bank;
      foreach (env.watch.requests[r]) begin
        watch_request_t request = env.watch.requests[r];
        if (request.op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE} &&
            request.tag.bank == bank && request.cycle < scoreboard.prefetches[p].sent &&
            (request.answered < 0 || request.answered > scoreboard.prefetches[p].sent + 1)) begin
          busy++;
        end
      end
      if (busy + reserve + 1 > per_bank) begin
        violations++;
        if (violations <= 5) begin
          sea_tb_report::error("dir_prefetch_yield", $sformatf(
                               "prefetch of line 0x%0h at %0d while %0d of bank %0d's %0d MSHRs were busy (reserve %0d)",
                               scoreboard.prefetches[p].line,
                               scoreboard.prefetches[p].sent,
                               busy,
                               bank,
                               per_bank,
                               reserve
                               ));
        end
      end
    end
    read_counter(REG_CNT_PF_ISSUED, issued);
    sea_tb_report::info("dir_prefetch_yield", {"scoreboard: ", scoreboard.summary()});
    void'(sea_tb_report::check(
        scoreboard.issued >= 5 && issued >= 5,
        "dir_prefetch_yield",
        $sformatf(
            "only %0d prefetches seen, CNT_PF_ISSUED %0d", scoreboard.issued, issued)
    ));
    void'(sea_tb_report::check(
        scoreboard.demand_misses >= 100,
        "dir_prefetch_yield",
        $sformatf(
            "only %0d demand misses", scoreboard.demand_misses)
    ));
    env.final_readback(touched);
  endtask
endclass
