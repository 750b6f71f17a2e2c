// every port but one floods bank 0 with misses, so the bank takes a request only when a wait
// entry frees; a single load from the remaining port must get in within a few turns of the
// crossbar and not wait for the flood to end. each port takes the single load in turn
class sea_test_dir_full_bank_fairness extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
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
    int unsigned waits;
    int unsigned flood;
    int unsigned rounds;
    int unsigned next_line;

    if (env.ports < 2) begin
      sea_tb_report::error("test", "the case needs a second port to compete with");
      return;
    end

    // wait entries of a bank, as the bank sizes them
    waits  = sea_tb_cfg::mshrs / sea_tb_cfg::banks + 8;
    flood  = 4 * waits;
    rounds = env.ports < 4 ? env.ports : 4;
    next_line = 0;

    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned probe_port;
      longint unsigned done_before;
      longint unsigned overtaken;
      longint started;
      sea_axi_item probe;
      sea_axi_item loads[$];

      probe_port = round;
      for (int unsigned p = 0; p < env.ports; p++) begin
        if (p == probe_port) continue;
        for (int unsigned i = 0; i < flood; i++) begin
          sea_axi_item item;
          env.model.init_line(fresh_line(next_line, 0));
          item = env.load_item({fresh_line(next_line, 0), 6'd0}, 2);
          next_line++;
          loads.push_back(item);
        end
      end

      // one posting thread per flooding port
      foreach (env.masters[p]) begin
        automatic int unsigned port = p;
        automatic int unsigned first = (p < probe_port ? p : p - 1) * flood;
        if (port == probe_port) continue;
        fork
          begin
            for (int unsigned i = 0; i < flood; i++) begin
              env.masters[port].post(loads[first+i]);
            end
          end
        join_none
      end

      // the bank is full once the flood has run for a few miss latencies
      env.wait_cycles(1000);
      done_before = 0;
      foreach (env.masters[p]) begin
        if (p != probe_port) done_before += env.masters[p].completed_reads;
      end
      env.model.init_line(fresh_line(next_line, 0));
      probe = env.load_item({fresh_line(next_line, 0), 6'd0}, 2);
      next_line++;
      started = longint'(sea_tb_report::cycle);
      env.masters[probe_port].post(probe);
      probe.wait_done();
      overtaken = 0;
      foreach (env.masters[p]) begin
        if (p != probe_port) overtaken += env.masters[p].completed_reads;
      end
      overtaken -= done_before;
      sea_tb_report::info("test", $sformatf(
                          "port %0d load done after %0d cycles, %0d flood loads done meanwhile",
                          probe_port, longint'(sea_tb_report::cycle) - started, overtaken));

      // the flood loads ahead of it are those already in the bank and one a port before the
      // crossbar takes it
      void'(sea_tb_report::check(
          overtaken <= longint'(2 * (waits + env.ports)),
          "test",
          $sformatf(
              "port %0d load waited while %0d flood loads were done, at most %0d expected",
              probe_port,
              overtaken,
              2 * (waits + env.ports)
          )
      ));
      foreach (loads[i]) begin
        loads[i].wait_done();
      end
      env.wait_ports_idle();
    end
  endtask
endclass
