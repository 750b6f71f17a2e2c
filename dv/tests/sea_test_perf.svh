// uniformly random single-beat hits from every port
class sea_test_perf_hit_rate extends sea_test_base;
  real target = 2.6;
  string figure_name = "hit_rate";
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

  virtual task port_loop(int unsigned port, ref bit running);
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
    figure(figure_name, rate, "accesses/cycle");
    void'(sea_tb_report::check(
        rate >= target, "perf", $sformatf("%0.3f hits a cycle, target %0.2f", rate, target)
    ));
  endtask
endclass

typedef struct {
  int unsigned bank;
  bit answered;
  bit with_data;
  bit [1:0] beats;
} reuse_request_t;

// streaming read misses against a fixed 160-cycle host latency
class sea_test_perf_stream extends sea_test_base;
  string figure_name = "stream_miss";
  int unsigned warm_cycles = 1500;
  int unsigned window = 5000;
  int unsigned burst_lines = 4;

  // mshr reuse: a bank whose every mshr is busy when one frees must send its next request in time
  bit measuring;
  bit watching;
  reuse_request_t reuse_open[link_tag_t];
  int unsigned busy[MAX_BANKS];
  longint freed[MAX_BANKS][$];
  int unsigned reuse_count;
  int unsigned reuse_late;
  longint reuse_max;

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

  function void settle(link_tag_t tag, longint cycle);
    reuse_request_t request;
    request = reuse_open[tag];
    if (!request.answered || (request.with_data && request.beats != 2'b11)) begin
      return;
    end
    if (busy[request.bank] == sea_tb_cfg::mshrs / sea_tb_cfg::banks && measuring) begin
      freed[request.bank].push_back(cycle);
    end
    busy[request.bank]--;
    reuse_open.delete(tag);
  endfunction

  task watch_reuse();
    virtual sea_link_tb_if link;
    longint cycle;
    link = env.link;
    while (watching) begin
      @(negedge env.ctrl.clk);
      cycle = longint'(sea_tb_report::cycle) + 1;
      if (link.d2h_req_valid === 1'b1 &&
          link.d2h_req_opcode inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE}) begin
        link_tag_t   tag;
        int unsigned bank;
        tag  = link.d2h_req_tag;
        bank = int'(tag.bank);
        if (freed[bank].size() != 0) begin
          longint gap;
          gap = cycle - freed[bank].pop_front();
          reuse_count++;
          if (gap > reuse_max) begin
            reuse_max = gap;
          end
          if (gap > MSHR_REUSE_OVERHEAD_CYCLES) begin
            reuse_late++;
          end
        end
        if (!reuse_open.exists(tag)) begin
          busy[bank]++;
        end
        reuse_open[tag] = '{bank: bank, answered: 1'b0, with_data: 1'b0, beats: 2'b00};
      end
      if (link.h2d_rsp_valid === 1'b1 && reuse_open.exists(
              link.h2d_rsp_tag
          ) && link.h2d_rsp_opcode inside {HRSP_GRANT_S, HRSP_GRANT_E, HRSP_GRANT_M}) begin
        reuse_open[link.h2d_rsp_tag].answered  = 1'b1;
        reuse_open[link.h2d_rsp_tag].with_data = link.h2d_rsp_with_data;
        settle(link.h2d_rsp_tag, cycle);
      end
      if (link.h2d_data_valid === 1'b1 && link.h2d_data_kind == HDATA_GRANT && reuse_open.exists(
              link.h2d_data_tag
          )) begin
        reuse_open[link_tag_t'(link.h2d_data_tag)].beats[link.h2d_data_beat] = 1'b1;
        settle(link.h2d_data_tag, cycle);
      end
    end
  endtask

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
    int unsigned unserved;
    running  = 1'b1;
    watching = 1'b1;
    fork
      watch_reuse();
    join_none
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        port_loop(port, running);
      join_none
    end
    env.wait_cycles(warm_cycles);
    start_beats = env.counts.h2d_data_beats;
    measuring   = 1'b1;
    env.wait_cycles(window);
    measuring = 1'b0;
    bytes_per_cycle = real'(env.counts.h2d_data_beats - start_beats) * 32.0 / real'(window);

    // a full bank that freed an mshr near the end of the window still owes its request
    env.wait_cycles(MSHR_REUSE_OVERHEAD_CYCLES + 1);
    unserved = 0;
    for (int unsigned b = 0; b < sea_tb_cfg::banks; b++) begin
      unserved += freed[b].size();
    end
    running  = 1'b0;
    watching = 1'b0;
    env.wait_ports_idle();
    figure(figure_name, bytes_per_cycle, "bytes/cycle");
    figure({figure_name, "_busy"}, bytes_per_cycle / 32.0 * 100.0, "percent");
    figure({figure_name, "_reuse_max"}, real'(reuse_max), "cycles");
    figure({figure_name, "_reuse_events"}, real'(reuse_count), "reuses");
    void'(sea_tb_report::check(
        bytes_per_cycle >= target(),
        "perf",
        $sformatf(
            "%0.3f bytes a cycle on h2d data, target %0.3f", bytes_per_cycle, target())
    ));

    // where the channel is the limit a full bank may have no miss waiting, so only the
    // builds whose mshrs limit the stream are held to the reuse bound
    if (real'(sea_tb_cfg::mshrs) * 64.0 / 160.0 >= 32.0) begin
      return;
    end
    void'(sea_tb_report::check(
        reuse_count != 0, "perf", "no mshr was reused while its bank was full"
    ));
    void'(sea_tb_report::check(
        reuse_late == 0 && unserved == 0,
        "perf",
        $sformatf(
            "%0d of %0d mshr reuses in a full bank took over %0d cycles (max %0d), %0d never came",
            reuse_late,
            reuse_count,
            MSHR_REUSE_OVERHEAD_CYCLES,
            reuse_max,
            unserved)
    ));
  endtask
endclass
