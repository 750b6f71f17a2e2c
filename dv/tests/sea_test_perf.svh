// uniformly random single-beat hits from every port
class sea_test_perf_hit_rate extends sea_test_base;
  real target = 2.6;
  int unsigned line_count = 1024;
  int unsigned warm_cycles = 500;
  int unsigned window = 4000;

  function new(sea_tb_env env);
    super.new(env);
    budget = 100000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
      env.masters[p].rready_pct = 100;
      env.masters[p].bready_pct = 100;
      env.masters[p].id_count   = 16;
      env.masters[p].max_reads  = 32;
      env.masters[p].max_writes = 32;
    end
  endfunction

  task port_loop(int unsigned port, ref bit running);
    while (running) begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      line = env.contiguous_line($urandom % line_count);
      item = env.load_item({line, 6'($urandom % 2 * 32)});
      env.masters[port].post(item);
    end
  endtask

  virtual task body();
    sea_axi_item items[$];
    bit running;
    longint unsigned start_count;
    longint unsigned end_count;
    real rate;

    // warm-up: every line written once, so every later access hits with write permission
    for (int unsigned i = 0; i < line_count; i++) begin
      sea_axi_item item;
      item = new();
      item.kind = AXI_WRITE;
      item.addr = {env.contiguous_line(i), 6'd0};
      item.len = 8'd1;
      item.wdata = '{random_beat(), random_beat()};
      item.wstrb = '{'1, '1};
      env.masters[port_of(i)].post(item);
      items.push_back(item);
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end

    running = 1'b1;
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        port_loop(port, running);
      join_none
    end
    env.wait_cycles(warm_cycles);
    start_count = 0;
    foreach (env.masters[p]) begin
      start_count += env.masters[p].completed;
    end
    env.wait_cycles(window);
    end_count = 0;
    foreach (env.masters[p]) begin
      end_count += env.masters[p].completed;
    end
    running = 1'b0;
    env.wait_ports_idle();
    rate = real'(end_count - start_count) / real'(window);
    figure("hit_rate", rate, "accesses/cycle");
    void'(sea_tb_report::check(
        rate >= target, "perf", $sformatf("%0.3f hits a cycle, target %0.2f", rate, target)
    ));
  endtask
endclass

// streaming read misses against a fixed 160-cycle host latency
class sea_test_perf_stream extends sea_test_base;
  string figure_name = "stream_miss";
  int unsigned warm_cycles = 1500;
  int unsigned window = 5000;
  int unsigned burst_lines = 4;

  function new(sea_tb_env env);
    super.new(env);
    budget = 100000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 160;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].rready_pct = 100;
      env.masters[p].id_count   = 16;
      env.masters[p].max_reads  = 16;
    end
  endfunction

  // bytes a cycle the channel must carry
  virtual function real target();
    real by_mshrs;
    by_mshrs = real'(sea_tb_cfg::mshrs) * 64.0 / 160.0;
    return 0.9 * (by_mshrs < 32.0 ? by_mshrs : 32.0);
  endfunction

  task port_loop(int unsigned port, ref bit running);
    logic [AXI_ADDR_W-1:0] next;
    next = env.pool_base + AXI_ADDR_W'(48'h0100_0000) * (port + 1);
    while (running) begin
      sea_axi_item item;
      item = env.load_item(next, burst_lines * 2);
      env.masters[port].post(item);
      next += AXI_ADDR_W'(burst_lines * LINE_BYTES);
    end
  endtask

  virtual task body();
    bit running;
    longint unsigned start_beats;
    real bytes_per_cycle;
    running = 1'b1;
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        port_loop(port, running);
      join_none
    end
    env.wait_cycles(warm_cycles);
    start_beats = env.counts.h2d_data_beats;
    env.wait_cycles(window);
    bytes_per_cycle = real'(env.counts.h2d_data_beats - start_beats) * 32.0 / real'(window);
    running = 1'b0;
    env.wait_ports_idle();
    figure(figure_name, bytes_per_cycle, "bytes/cycle");
    figure({figure_name, "_busy"}, bytes_per_cycle / 32.0 * 100.0, "percent");
    void'(sea_tb_report::check(
        bytes_per_cycle >= target(),
        "perf",
        $sformatf(
            "%0.3f bytes a cycle on h2d data, target %0.3f", bytes_per_cycle, target())
    ));
  endtask
endclass
