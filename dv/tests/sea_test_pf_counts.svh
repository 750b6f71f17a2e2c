// walker probes with a demand load of the line at a later offset each round, and after the
// first rounds a store of the second agent that takes the copy right behind the grant
class sea_test_dir_pf_counts extends sea_test_prefetch_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 600000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 160;
    env.host.home.grant_e_percent = 0;
  endfunction

  // the probe's read of the hinted line, or -1
  function int probe_read(logic [LINE_ADDR_W-1:0] line, longint since);
    foreach (env.watch.requests[r]) begin
      if (env.watch.requests[r].line == line && env.watch.requests[r].cycle >= since &&
          env.watch.requests[r].op == DREQ_RD_SHARED) begin
        return r;
      end
    end
    return -1;
  endfunction

  task wait_until(longint cycle);
    while (longint'(sea_tb_report::cycle) < cycle) env.wait_cycles(1);
  endtask

  virtual task body();
    logic [15:0] next_only[$];
    int unsigned quiet_rounds = 4;
    int unsigned rounds = 32;
    int unsigned first_offset = 140;
    longint counter[string];
    next_only = '{16'd0};
    set_pf_ctrl(1'b0, 1'b1);
    clear_counters();

    for (int unsigned round = 0; round < rounds; round++) begin
      logic [LINE_ADDR_W-1:0] line;
      sea_axi_item hint;
      sea_axi_item load;
      longint since;
      longint sent;
      int read;
      line = scattered_line();
      write_node(line, 64'd0, 64'd0);
      env.model.init_line(line);
      touch(line);
      since = longint'(sea_tb_report::cycle);
      hint  = hint_item(pointer_of(line), next_only, 1, 20 + round);
      env.run_item(0, hint);

      read = -1;
      for (int unsigned wait_cycles = 0; wait_cycles < 400 && read < 0; wait_cycles++) begin
        read = probe_read(line, since);
        if (read < 0) env.wait_cycles(1);
      end
      if (!sea_tb_report::check(
              read >= 0,
              "dir_pf_counts",
              $sformatf(
                  "round %0d: no probe read of the hinted line", round)
          )) begin
        continue;
      end
      sent = env.watch.requests[read].cycle;

      // the second agent asks for the line while the probe's read is at the home, so the home
      // snoops the device right behind its grant. the snoop is answered as soon as the probe
      // itself is performed, so a load that joined the MSHR misses again
      wait_until(sent + 100);
      if (round >= quiet_rounds) env.host.peer.start(line_t'(line), PEER_STORE);
      load = env.load_item({line, 6'd0}, 2);
      load.stream = STREAM_ID_W'(20 + round);
      wait_until(sent + first_offset + round);
      env.masters[round%env.ports].post(load);
      load.wait_done();
      scoreboard.demand(load);
      sea_tb_report::info("dir_pf_counts", $sformatf(
                          "round %0d: read at %0d, granted at %0d, load accepted at %0d",
                          round,
                          sent,
                          env.watch.requests[read].answered,
                          load.accept_cycle
                          ));
      env.quiesce();
    end

    read_counter(REG_CNT_PF_ISSUED, counter["issued"]);
    read_counter(REG_CNT_PF_USED, counter["used"]);
    read_counter(REG_CNT_PF_LATE, counter["late"]);
    read_counter(REG_CNT_PF_UNUSED, counter["unused"]);
    read_counter(REG_CNT_DEMAND_MISS, counter["demand_miss"]);
    scoreboard.margin = 8;
    scoreboard.count();
    sea_tb_report::info("dir_pf_counts", $sformatf(
                        "counters: issued %0d used %0d late %0d unused %0d demand misses %0d",
                        counter["issued"],
                        counter["used"],
                        counter["late"],
                        counter["unused"],
                        counter["demand_miss"]
                        ));
    sea_tb_report::info("dir_pf_counts", {"scoreboard: ", scoreboard.summary()});

    // a load accepted within the margin of a grant may be late in the bank and a use in the
    // scoreboard, or the other way round; their sum must agree
    void'(sea_tb_report::check(
        counter["issued"] == longint'(scoreboard.issued),
        "dir_pf_counts",
        $sformatf(
            "CNT_PF_ISSUED %0d, scoreboard %0d", counter["issued"], scoreboard.issued)
    ));
    void'(sea_tb_report::check(
        counter["used"] + counter["late"] == longint'(scoreboard.used + scoreboard.late),
        "dir_pf_counts",
        $sformatf(
            "CNT_PF_USED + CNT_PF_LATE %0d, scoreboard %0d (%0d lost copies)",
            counter["used"] + counter["late"],
            scoreboard.used + scoreboard.late,
            scoreboard.lost)
    ));
    void'(sea_tb_report::check(
        counter["unused"] == longint'(scoreboard.unused),
        "dir_pf_counts",
        $sformatf(
            "CNT_PF_UNUSED %0d, scoreboard %0d", counter["unused"], scoreboard.unused)
    ));
    void'(sea_tb_report::check(
        counter["demand_miss"] == longint'(scoreboard.demand_misses),
        "dir_pf_counts",
        $sformatf(
            "CNT_DEMAND_MISS %0d, scoreboard %0d", counter["demand_miss"], scoreboard.demand_misses)
    ));

    // the case the test is for: a load that found the prefetched copy gone and read the line
    // again, and one that the prefetch served
    void'(sea_tb_report::check(
        scoreboard.lost > 0 && scoreboard.used + scoreboard.late > 0,
        "dir_pf_counts",
        $sformatf(
            "%0d loads found the copy gone and %0d were served by the prefetch",
            scoreboard.lost,
            scoreboard.used + scoreboard.late)
    ));
    env.final_readback(touched);
  endtask
endclass
