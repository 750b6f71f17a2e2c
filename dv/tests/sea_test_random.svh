// the random suite: engines, the peer agent and host snoops against a small pool
class sea_test_rnd_coherence extends sea_test_base;
  int unsigned operations = 1200;
  sea_traffic  traffic;

  function new(sea_tb_env env);
    super.new(env);
    budget = 600000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    home.fixed_latency = 1'b0;
    home.delay_max = '{150, 40, 150, 40};
    home.retry_percent = 8;
    home.snoop_race_percent = 15;
    home.starve_percent = '{4, 4, 4, 4};
    env.host.peer.issue_percent = 12;
    foreach (env.masters[p]) begin
      env.masters[p].rready_pct = 70;
      env.masters[p].bready_pct = 70;
    end
  endfunction

  virtual function void build_pool();
    traffic = new(env);
    for (int unsigned i = 0; i < 8; i++) begin
      traffic.lines.push_back(env.contiguous_line(i));
      traffic.burst_lines.push_back(env.contiguous_line(i));
    end
    for (int unsigned i = 0; i < sea_tb_cfg::ways + 4; i++) begin
      traffic.lines.push_back(env.conflict_line(i));
    end
    foreach (traffic.lines[i]) begin
      env.model.init_line(traffic.lines[i]);
      touch(traffic.lines[i]);
    end
  endfunction

  // the lines the second agent uses too
  virtual function void share_pool();
    env.host.peer.set_pool(traffic.lines);
  endfunction

  virtual task body();
    build_pool();
    share_pool();
    // the same total at eight ports as at four, to keep the 8-port corners within the ci time
    traffic.run(operations * 4 / (env.ports > 4 ? env.ports : 4));
    env.final_readback(touched);
    void'(sea_tb_report::check(
        env.model.loads_checked > operations / 4 &&
                               env.model.atomics_checked > 0 && env.counts.snoops > 0,
        "rnd_coherence",
        $sformatf(
            "thin run: %0d loads, %0d atomics, %0d snoops",
            env.model.loads_checked,
            env.model.atomics_checked,
            env.counts.snoops)
    ));
  endtask
endclass
