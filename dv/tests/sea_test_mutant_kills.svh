// a double-bit error in a dirty line reaches the host as poisoned snoop data
class sea_test_dir_snoop_poison extends sea_test_error_base;
  int unsigned snoop_beats[int unsigned];
  int unsigned snoop_poisoned[int unsigned];

  function new(sea_tb_env env);
    super.new(env);
  endfunction

  // snoop data beats by snoop id, read from the link
  task watch_snoop_data();
    forever begin
      @(negedge env.ctrl.clk);
      if (env.link.rst_n === 1'b1 && env.link.d2h_data_valid === 1'b1 &&
          env.link.d2h_data_kind == DDATA_SNOOP) begin
        int unsigned id;
        id = int'(env.link.d2h_data_tag[SNP_ID_W-1:0]);
        if (!snoop_beats.exists(id)) begin
          snoop_beats[id] = 0;
          snoop_poisoned[id] = 0;
        end
        snoop_beats[id]++;
        if (env.link.d2h_data_poison === 1'b1) begin
          snoop_poisoned[id]++;
        end
      end
    end
  endtask

  virtual task body();
    sea_axi_item item;
    logic [31:0] ce;
    logic [31:0] ue;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned bank;
    int unsigned word;
    int snoop;
    longint since;
    string what;
    fork
      watch_snoop_data();
    join_none
    for (int unsigned k = 0; k < 4; k++) begin
      bank = k % sea_tb_cfg::banks;
      word = (k * 5 + 3) % WORDS_PER_LINE;
      line = fresh_line(40 + k, bank);
      what = $sformatf("snoop poison %0d", k);

      // dirty, then rewritten with two flipped bits in one word
      env.model.init_line(line);
      store_line(port_of(k), line, random_line(), item);
      clear_error_log();
      error_counts(ce, ue);
      inject(1'b1, 1'b1, 1'b0, k + 2, k + 20, bank, word);
      store_line(port_of(k + 1), line, random_line(), item);
      expect_applied(what);

      // the peer's store invalidates the device copy
      snoop_beats.delete();
      snoop_poisoned.delete();
      since = longint'(sea_tb_report::cycle);
      env.host.peer.start(line, PEER_STORE);
      sea_test_steps::wait_snoop(env, line, since, 2000, snoop);
      if (!sea_tb_report::check(
              snoop >= 0, "test", $sformatf("%s: no snoop answered for line 0x%0h", what, line)
          )) begin
        continue;
      end
      void'(sea_tb_report::check(
          env.watch.snoops[snoop].op == SNP_INV && env.watch.snoops[snoop].answer == SRSP_I_FWD_M,
          "test",
          $sformatf(
              "%s: %s to the dirty line answered %s, expected SnpInv answered RspIFwdM",
              what,
              snoop_name(
                  env.watch.snoops[snoop].op
              ),
              snoop_response_name(
                  env.watch.snoops[snoop].answer
              ))
      ));
      env.quiesce();
      void'(sea_tb_report::check(
          snoop_beats.exists(
              env.watch.snoops[snoop].id
          ) && snoop_beats[env.watch.snoops[snoop].id] == 2 &&
              snoop_poisoned[env.watch.snoops[snoop].id] == 2,
          "test",
          $sformatf(
              "%s: snoop id %0d sent %0d data beats, %0d poisoned, expected 2 poisoned",
              what,
              env.watch.snoops[snoop].id,
              snoop_beats.exists(
                  env.watch.snoops[snoop].id
              ) ? snoop_beats[env.watch.snoops[snoop].id] : 0,
              snoop_poisoned.exists(
                  env.watch.snoops[snoop].id
              ) ? snoop_poisoned[env.watch.snoops[snoop].id] : 0)
      ));
      expect_counts(ce, ue, 0, 1, what);
      expect_error_record(ERR_DATA_UE, line, what);
    end
  endtask
endclass

// the logged syndrome of a single tag error against the testbench's own code
class sea_test_dir_tag_syndrome extends sea_test_error_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  function int unsigned log2(int unsigned value);
    int unsigned bits;
    bits = 0;
    while ((1 << bits) < value) begin
      bits++;
    end
    return bits;
  endfunction

  function int unsigned tag_bits();
    return LINE_ADDR_W - log2(sea_tb_cfg::banks) - log2(sea_tb_cfg::sets());
  endfunction

  // data bits of a tag entry: tag, state (2), owner, poison, prefetched, source and stream id (6)
  function int unsigned entry_bits();
    return tag_bits() + 2 + 1 + 1 + 1 + 1 + 6;
  endfunction

  function int unsigned hamming_bits(int unsigned data_bits);
    int unsigned bits;
    bits = 1;
    while ((1 << bits) < data_bits + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  // extended hamming code position of data bit index
  function int unsigned data_position(int unsigned index);
    int unsigned position;
    int unsigned count;
    position = 2;
    count = 0;
    forever begin
      position++;
      if ((position & (position - 1)) != 0) begin
        if (count == index) begin
          return position;
        end
        count++;
      end
    end
  endfunction

  // syndrome of one flipped code bit, code bits ordered {parity, hamming, data}
  function int unsigned single_syndrome(int unsigned code_bit);
    int unsigned data_bits;
    int unsigned check_bits;
    data_bits  = entry_bits();
    check_bits = hamming_bits(data_bits);
    if (code_bit < data_bits) begin
      return (1 << check_bits) | data_position(code_bit);
    end else if (code_bit < data_bits + check_bits) begin
      return (1 << check_bits) | (1 << (code_bit - data_bits));
    end
    return 1 << check_bits;
  endfunction

  virtual task body();
    sea_axi_item item;
    logic [31:0] ce;
    logic [31:0] ue;
    logic [31:0] syndrome;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned bank;
    int unsigned code_bits[$];
    string what;

    // tag bits, state bits, stream id bits, a hamming bit and the parity bit
    code_bits.push_back(0);
    code_bits.push_back(5);
    code_bits.push_back(tag_bits());
    code_bits.push_back(tag_bits() + 1);
    code_bits.push_back(tag_bits() + 6);
    code_bits.push_back(entry_bits() - 1);
    code_bits.push_back(entry_bits() + 2);
    code_bits.push_back(entry_bits() + hamming_bits(entry_bits()));
    sea_tb_report::info(
        "test", $sformatf(
        "tag entry %0d data bits and %0d hamming bits", entry_bits(), hamming_bits(entry_bits())));
    foreach (code_bits[k]) begin
      bank = k % sea_tb_cfg::banks;
      line = fresh_line(50 + k, bank);
      what = $sformatf("tag single bit %0d", code_bits[k]);
      env.model.init_line(line);
      clear_error_log();
      error_counts(ce, ue);
      inject(1'b0, 1'b0, 1'b0, code_bits[k], 0, bank, 0);
      load_line(port_of(k), line, item);
      expect_applied(what);
      load_line(port_of(k + 1), line, item);
      expect_counts(ce, ue, 1, 0, what);
      expect_error_record(ERR_TAG_CE, line, what);
      env.apb.read_ok(REG_ERR_SYNDROME, syndrome);
      void'(sea_tb_report::check(
          syndrome[7:0] == 8'(single_syndrome(
              code_bits[k]
          )),
          "test",
          $sformatf(
              "%s: ERR_SYNDROME 0x%02h, expected 0x%02h",
              what,
              syndrome[7:0],
              single_syndrome(
                  code_bits[k]
              ))
      ));
    end
    env.final_readback(touched);
  endtask
endclass

// atomics outside the map back to back while the read channel is held
class sea_test_dir_atomic_decerr_stall extends sea_test_base;
  logic [AXI_ADDR_W-1:0] outside = 48'h0000_0000_2000;
  longint unsigned r_beats;
  longint unsigned b_beats;

  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
  endfunction

  task count_responses(int unsigned port);
    forever begin
      @(negedge env.ctrl.clk);
      if (sea_tb_vifs::axi[port].rvalid === 1'b1 && sea_tb_vifs::axi[port].rready === 1'b1) begin
        r_beats++;
      end
      if (sea_tb_vifs::axi[port].bvalid === 1'b1 && sea_tb_vifs::axi[port].bready === 1'b1) begin
        b_beats++;
      end
    end
  endtask

  virtual task body();
    logic [LINE_ADDR_W-1:0] line;
    sea_axi_item item;
    for (int unsigned p = 0; p < env.ports; p++) begin
      sea_axi_item   items  [$];
      sea_axi_master master;
      int unsigned   count;
      master  = env.masters[p];
      r_beats = 0;
      b_beats = 0;
      fork
        count_responses(p);
      join_none
      for (int unsigned round = 0; round < 3; round++) begin
        longint unsigned r_before;
        longint unsigned b_before;
        string what;
        what = $sformatf("port %0d round %0d", p, round);
        count = 4 + 2 * round;
        r_before = r_beats;
        b_before = b_beats;
        master.rready_pct = 0;
        master.aw_gap_pct = 0;
        master.w_gap_pct = 0;
        master.bready_pct = round == 1 ? 0 : 100;
        for (int unsigned i = 0; i < count; i++) begin
          if (i % 2 == 0) begin
            item = env.atomic_item(WOP_FETCH_ADD, outside + AXI_ADDR_W'(i * 64 + 8), 1'b1, 64'(i));
          end else begin
            item = env.atomic_item(WOP_CMP_SWAP, outside + AXI_ADDR_W'(i * 64 + 4), 1'b0, 64'(i),
                                   64'(i + 1));
          end
          item.allowed_resp.push_back(2'(RESP_DECERR));
          master.post(item);
          items.push_back(item);
        end
        env.wait_cycles(200);
        master.rready_pct = 100;
        master.bready_pct = 100;
        for (int unsigned wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
          bit all_done;
          all_done = 1'b1;
          foreach (items[i]) begin
            all_done &= items[i].done;
          end
          if (all_done) begin
            break;
          end
          @(posedge env.ctrl.clk);
        end
        foreach (items[i]) begin
          void'(sea_tb_report::check(
              items[i].done && items[i].rresp.size() == 1 && items[i].rresp[0] == 2'(RESP_DECERR) &&
                  items[i].bresp == 2'(RESP_DECERR),
              "test",
              $sformatf(
                  "%s atomic %0d: done %0d, %0d r beats, rresp %0d, bresp %0d, expected one r and one b, both DECERR",
                  what,
                  i,
                  items[i].done,
                  items[i].rresp.size(),
                  items[i].rresp.size() != 0 ? items[i].rresp[0] : 0,
                  items[i].bresp)
          ));
        end
        env.wait_cycles(50);
        void'(sea_tb_report::check(
            r_beats - r_before == count && b_beats - b_before == count,
            "test",
            $sformatf(
                "%s: %0d r beats and %0d b for %0d atomics",
                what,
                r_beats - r_before,
                b_beats - b_before,
                count)
        ));
        items.delete();
      end
      master.rready_pct = 80;
      master.bready_pct = 80;
      master.aw_gap_pct = 30;
      master.w_gap_pct  = 20;
    end

    // a line inside the window still works after the errors
    line = fresh_line(0, 0);
    env.model.init_line(line);
    store_line(0, line, random_line(), item);
    env.final_readback(touched);
  endtask
endclass

// a store to a shared line while every mshr waits on a slow home
class sea_test_dir_upgrade_no_mshr extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent   = 0;
    env.host.home.grant_e_percent = 0;
  endfunction

  virtual task body();
    sea_axi_item item;
    sea_axi_item loads[$];
    sea_axi_item stores[$];
    logic [LINE_ADDR_W-1:0] shared;
    logic [AXI_DATA_W-1:0] values[2];
    int unsigned bank;
    int unsigned per_bank;
    longint since;
    logic [31:0] hits_before;
    logic [31:0] misses_before;
    logic [31:0] hits_after;
    logic [31:0] misses_after;
    per_bank = sea_tb_cfg::mshrs / sea_tb_cfg::banks;
    for (int unsigned round = 0; round < 4; round++) begin
      string what;
      what   = $sformatf("round %0d", round);
      bank   = round % sea_tb_cfg::banks;
      shared = fresh_line(200 + round, bank);
      env.model.init_line(shared);
      env.host.home.latency = 160;
      load_line(port_of(round), shared, item);

      // every mshr of the bank waits on a slow home
      env.host.home.latency = 1500;
      for (int unsigned i = 0; i < per_bank; i++) begin
        logic [LINE_ADDR_W-1:0] line;
        line = fresh_line(300 + round * 64 + i, bank);
        env.model.init_line(line);
        item = env.load_item({line, 6'd0}, 2);
        env.masters[port_of(i)].post(item);
        loads.push_back(item);
        touch(line);
      end
      env.wait_cycles(100);

      // two stores in order to the shared line, then a load of it
      env.apb.read_ok(REG_CNT_HIT, hits_before);
      env.apb.read_ok(REG_CNT_MISS, misses_before);
      since = longint'(sea_tb_report::cycle);
      foreach (values[v]) begin
        values[v] = random_beat();
        item = env.store_item({shared, 6'd0}, values[v]);
        item.id = 3'd5;
        item.id_fixed = 1'b1;
        env.masters[port_of(round)].post(item);
        stores.push_back(item);
      end
      foreach (stores[i]) begin
        stores[i].wait_done();
      end
      foreach (loads[i]) begin
        loads[i].wait_done();
      end
      env.apb.read_ok(REG_CNT_HIT, hits_after);
      env.apb.read_ok(REG_CNT_MISS, misses_after);
      env.host.home.latency = 160;

      // each port line request counts once, as a hit or a miss, however often it replays
      void'(sea_tb_report::check(
          hits_after - hits_before + misses_after - misses_before == 2 &&
              misses_after != misses_before,
          "test",
          $sformatf(
              "%s: CNT_HIT rose by %0d and CNT_MISS by %0d for two stores, expected 2 in all with a miss",
              what,
              hits_after - hits_before,
              misses_after - misses_before)
      ));
      item = env.load_item({shared, 6'd0}, 1);
      env.run_item(port_of(round + 1), item);
      void'(sea_tb_report::check(
          stores[0].complete_cycle <= stores[1].complete_cycle &&
              item.rdata.size() == 1 && item.rdata[0] == values[1],
          "test",
          $sformatf(
              "%s: stores done at %0d and %0d, line reads 0x%0h, expected the second store 0x%0h",
              what,
              stores[0].complete_cycle,
              stores[1].complete_cycle,
              item.rdata.size() != 0 ? item.rdata[0] : '0,
              values[1])
      ));
      void'(sea_tb_report::check(
          env.watch.count_requests(
              shared, since
          ) == 1,
          "test",
          $sformatf(
              "%s: %0d requests for the shared line, expected one upgrade",
              what,
              env.watch.count_requests(
                  shared, since
              ))
      ));
      touch(shared);
      loads.delete();
      stores.delete();
    end
    env.final_readback(touched);
  endtask
endclass

// store misses without gaps, two to each line, so every fill merges a waiting store; a bank
// whose every mshr is busy when one frees sends its next request within the reuse bound
class sea_test_dir_fill_store_stream extends sea_test_perf_stream;
  int unsigned stream_lines = 640;
  int unsigned stores_per_line = 2;
  string test_name = "dir_fill_store_stream";

  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
  endfunction

  virtual function void configure();
    super.configure();
    env.host.home.grant_e_percent = 100;
    foreach (env.masters[p]) begin
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
      env.masters[p].bready_pct = 100;
      env.masters[p].id_count   = 16;
      env.masters[p].max_writes = 24;
    end
  endfunction

  // lines in distinct sets of a fresh region, so nothing is evicted
  task store_loop(int unsigned port, int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = env.pool_base[AXI_ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(48'h20_0000) +
          LINE_ADDR_W'(port * count + i);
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

  // fewest stores outstanding at the ports while the stream runs, to show a backlog
  int unsigned fewest_writes = 1000;

  task sample_backlog(int unsigned until_posted);
    while (measuring) begin
      int unsigned outstanding;
      int unsigned posted_total;
      @(posedge env.ctrl.clk);
      outstanding  = 0;
      posted_total = 0;
      foreach (env.masters[p]) begin
        outstanding += env.masters[p].writes_out;
        posted_total += int'(env.masters[p].completed_writes) + env.masters[p].writes_out;
      end
      if (posted_total < until_posted && reuse_count != 0 && outstanding < fewest_writes) begin
        fewest_writes = outstanding;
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
    fork
      sample_backlog(stores_per_line * per_port * env.ports);
    join_none
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        store_loop(port, per_port);
      join_none
    end
    env.wait_cycles(200);
    env.wait_ports_idle();
    measuring = 1'b0;
    env.wait_cycles(MSHR_REUSE_OVERHEAD_CYCLES + 1);
    unserved = 0;
    for (int unsigned b = 0; b < sea_tb_cfg::banks; b++) begin
      unserved += freed[b].size();
    end
    watching = 1'b0;
    figure({test_name, "_reuse_max"}, real'(reuse_max), "cycles");
    figure({test_name, "_reuse_events"}, real'(reuse_count), "reuses");
    figure({test_name, "_fewest_stores_out"}, real'(fewest_writes), "stores");
    void'(sea_tb_report::check(
        reuse_count >= 16,
        "test",
        $sformatf(
            "only %0d mshr reuses in a full bank for %0d lines", reuse_count, stream_lines)
    ));

    // the last fills of the stream free mshrs with nothing left to send
    void'(sea_tb_report::check(
        reuse_late == 0,
        "test",
        $sformatf(
            "%0d of %0d mshr reuses in a full bank took over %0d cycles (max %0d), %0d never came",
            reuse_late,
            reuse_count,
            MSHR_REUSE_OVERHEAD_CYCLES,
            reuse_max,
            unserved)
    ));
    env.final_readback(touched);
  endtask
endclass

// snoop answers held at the device while hits stream through the bank, then released
class sea_test_dir_snoop_answer_hold extends sea_test_base;
  int unsigned snoop_lines = 32;
  int unsigned hold_cycles = 600;
  bit hammering;
  longint arrivals[$];
  longint data_done[$];
  int open_index[int unsigned];

  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent   = 0;
    env.host.home.grant_e_percent = 100;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].rready_pct = 100;
      env.masters[p].max_reads  = 16;
      env.masters[p].id_count   = 16;
    end
  endfunction

  // arrival and last data beat of each snoop; an id is not reused before both are on the link
  task watch_snoops();
    forever begin
      @(negedge env.ctrl.clk);
      if (env.link.rst_n !== 1'b1) begin
        continue;
      end
      if (env.link.h2d_snp_valid === 1'b1) begin
        arrivals.push_back(longint'(sea_tb_report::cycle) + 1);
        data_done.push_back(-1);
        open_index[int'(env.link.h2d_snp_id)] = arrivals.size() - 1;
      end
      if (env.link.d2h_data_valid === 1'b1 && env.link.d2h_data_kind == DDATA_SNOOP &&
          env.link.d2h_data_beat === 1'b1 &&
          open_index.exists(
              int'(env.link.d2h_data_tag[SNP_ID_W-1:0])
          )) begin
        data_done[open_index[int'(env.link.d2h_data_tag[SNP_ID_W-1:0])]] =
            longint'(sea_tb_report::cycle) + 1;
        open_index.delete(int'(env.link.d2h_data_tag[SNP_ID_W-1:0]));
      end
    end
  endtask

  task hammer(int unsigned port, logic [LINE_ADDR_W-1:0] hot[$]);
    while (hammering) begin
      sea_axi_item item;
      item = env.load_item({hot[$urandom%hot.size()], 6'($urandom % 2 * 32)});
      env.masters[port].post(item);
    end
  endtask

  virtual task body();
    logic [LINE_ADDR_W-1:0] lines[$];
    logic [LINE_ADDR_W-1:0] hot[$];
    sea_axi_item items[$];
    sea_axi_item item;
    int unsigned first_snoop;
    int unsigned late;
    int unsigned worst;
    int unsigned data_worst;
    longint released_at;
    sea_home_model home;
    home = env.host.home;

    // the device holds the snoop lines modified and the hot lines clean, all in bank 0
    for (int unsigned i = 0; i < snoop_lines; i++) begin
      lines.push_back(fresh_line(1200 + i, 0));
      env.model.init_line(lines[i]);
      item = env.store_item({lines[i], 6'd0}, random_beat());
      env.masters[port_of(i)].post(item);
      items.push_back(item);
      touch(lines[i]);
    end
    for (int unsigned i = 0; i < 8; i++) begin
      hot.push_back(fresh_line(1400 + i, 0));
      env.model.init_line(hot[i]);
      item = env.load_item({hot[i], 6'd0}, 2);
      env.masters[port_of(i)].post(item);
      items.push_back(item);
      touch(hot[i]);
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end
    env.quiesce();

    // the home keeps every snoop answer credit, so answer headers wait once the device's
    // credits are spent; the hold is longer than the home's credit return limit, which the
    // monitor then waives
    env.host.snoop_latency.bound = 1000000;
    env.host.protocol.credit_return_limit = 1000000;
    home.credit_return_limit = 1000000;
    home.credit_delay[D2H_SNPRSP] = 1000000;
    fork
      watch_snoops();
    join_none
    hammering = 1'b1;
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        hammer(port, hot);
      join_none
    end
    first_snoop = env.watch.snoops.size();
    foreach (lines[i]) begin
      env.host.peer.start(lines[i], PEER_STORE);
    end
    env.wait_cycles(hold_cycles);

    // released while hits still stream
    released_at = longint'(sea_tb_report::cycle);
    home.credit_delay[D2H_SNPRSP] = 0;
    home.credit_return_limit = 4;
    env.wait_cycles(400);
    hammering = 1'b0;
    env.wait_ports_idle();
    env.quiesce();
    env.host.snoop_latency.bound = SNOOP_BOUND_CYCLES;
    env.host.protocol.credit_return_limit = 4;

    // the device may hold forwarded data until its header goes, so only the count is checked
    void'(sea_tb_report::check(
        arrivals.size() == snoop_lines,
        "test",
        $sformatf(
            "%0d snoops seen for %0d lines", arrivals.size(), snoop_lines)
    ));
    foreach (arrivals[i]) begin
      if (data_done[i] >= 0 && data_done[i] - arrivals[i] > longint'(data_worst)) begin
        data_worst = int'(data_done[i] - arrivals[i]);
      end
      void'(sea_tb_report::check(
          data_done[i] >= 0, "test", $sformatf("snoop %0d forwarded no data", i)
      ));
    end

    // once credits flow, every header keeps the bound, counted from its arrival or the release
    void'(sea_tb_report::check(
        env.watch.snoops.size() - first_snoop == snoop_lines,
        "test",
        $sformatf(
            "%0d snoops for %0d lines", env.watch.snoops.size() - first_snoop, snoop_lines)
    ));
    for (int unsigned i = first_snoop; i < env.watch.snoops.size(); i++) begin
      longint start;
      longint answered;
      start = env.watch.snoops[i].arrival > released_at ? env.watch.snoops[i].arrival : released_at;
      answered = env.watch.snoops[i].answered;
      if (answered >= 0 && answered - start > longint'(worst)) begin
        worst = int'(answered - start);
      end
      if (answered < 0 || answered - start > longint'(SNOOP_BOUND_CYCLES)) begin
        late++;
        sea_tb_report::error("test", $sformatf(
                             "snoop id %0d line 0x%0h arrived %0d, released %0d, answered %0d",
                             env.watch.snoops[i].id,
                             env.watch.snoops[i].line,
                             env.watch.snoops[i].arrival,
                             released_at,
                             answered
                             ));
      end
    end
    figure("dir_snoop_answer_hold_data_worst", real'(data_worst), "cycles after arrival");
    figure("dir_snoop_answer_hold_worst", real'(worst), "cycles after release or arrival");
    env.final_readback(touched);
  endtask
endclass

// device memory reads of the master, split into window lines and everything else
class sea_devmem_read_log extends sea_devmem_observer;
  longint unsigned data_bytes;
  longint unsigned other_offsets[$];
  longint unsigned data_reads;

  function new(longint unsigned data_bytes);
    this.data_bytes = data_bytes;
  endfunction

  virtual function void devmem_event(devmem_event_t item);
    longint unsigned offset;
    if (item.kind != DEVMEM_READ_ISSUED) begin
      return;
    end
    offset = longint'(item.line) << 6;
    if (offset < data_bytes) begin
      data_reads++;
    end else begin
      other_offsets.push_back(offset);
    end
  endfunction

  function void clear();
    other_offsets.delete();
    data_reads = 0;
  endfunction
endclass

// a device window longer than 64 GiB ends at its base plus 64 GiB
class sea_test_dir_dev_window_end extends sea_test_dbuild_base;
  localparam logic [PAGE_W-1:0] MAX_PAGES = PAGE_W'(36'h100_0000);

  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    initial_bias = '1;
  endfunction

  task expect_response(sea_axi_item item, logic [1:0] expected, string what);
    logic [1:0] response;
    response = item.is_write_side() ? item.bresp : item.rresp[0];
    void'(sea_tb_report::check(
        response == expected,
        "dir_dev_window_end",
        $sformatf(
            "%s at 0x%0h answered %0d, expected %0d", what, item.addr, response, expected)
    ));
  endtask

  virtual task body();
    sea_axi_item item;
    logic [PAGE_W-1:0] limit;
    logic [LINE_ADDR_W-1:0] beyond;
    open_device_window();

    // the limit sits 16 pages past base plus 64 GiB
    limit = DEV_BASE + MAX_PAGES + PAGE_W'(16);
    env.apb.write_ok(REG_DEV_LIMIT_LO, 32'(limit));
    env.apb.write_ok(REG_DEV_LIMIT_HI, 32'(limit >> 32));

    // inside the window
    load_line(port_of(0), device_line(0, 0), item);
    expect_response(item, 2'(RESP_OKAY), "load of page 0");
    store_line(port_of(1), device_line(DEV_PAGES - 1, 63), random_line(), item);
    expect_response(item, 2'(RESP_OKAY), "store to the last page the test maps");

    // at and just above base plus 64 GiB
    for (int unsigned k = 0; k < 4; k++) begin
      beyond = (LINE_ADDR_W'(DEV_BASE + MAX_PAGES + PAGE_W'(k * 5)) << 6) + LINE_ADDR_W'(k);
      item = env.load_item({beyond, 6'd0}, 2);
      env.run_item(port_of(k), item);
      expect_response(item, 2'(RESP_DECERR), $sformatf("load %0d past the 64 GiB end", k));
      item = env.store_item({beyond, 6'd0}, random_beat());
      env.run_item(port_of(k + 1), item);
      expect_response(item, 2'(RESP_DECERR), $sformatf("store %0d past the 64 GiB end", k));
    end
    void'(sea_tb_report::check(
        devmem.violations == 0, "dir_dev_window_end", "device memory model saw a violation"
    ));
    env.host.peer.set_pool(touched);
    finish();
  endtask
endclass

// the bias table fetch follows BIAS_BASE, and other register writes keep the cached table
class sea_test_dir_bias_base extends sea_test_dbuild_base;
  sea_devmem_read_log reads;

  function new(sea_tb_env env);
    super.new(env);
    reads = new(64'(DEV_PAGES) * 4096);
    devmem.observers.push_back(reads);
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    initial_bias = '1;
  endfunction

  // line offset of the table word of a window page
  function longint unsigned table_line_offset(longint unsigned base, int unsigned page);
    return (base + 8 * (page / 64)) & ~64'h3f;
  endfunction

  // the table moves; the testbench's copy of it moves along
  task move_table(longint unsigned base, bit write_high);
    env.quiesce();
    devmem.write_word(48'(base), 64'(initial_bias));
    device.table_offset = base;
    env.apb.write_ok(REG_BIAS_BASE_LO, 32'(base));
    if (write_high) begin
      env.apb.write_ok(REG_BIAS_BASE_HI, 32'(base >> 32));
    end
    reads.clear();
  endtask

  // the first miss after a move reads the table word at the new base and nothing else
  task expect_fetch(longint unsigned base, int unsigned page, int unsigned index, string what);
    sea_axi_item item;
    load_line(port_of(index), device_line(page, index), item);
    env.quiesce();
    void'(sea_tb_report::check(
        reads.other_offsets.size() != 0,
        "dir_bias_base",
        $sformatf(
            "%s: no table read on the master after the base was written", what)
    ));
    foreach (reads.other_offsets[i]) begin
      void'(sea_tb_report::check(
          reads.other_offsets[i] == table_line_offset(
              base, page
          ),
          "dir_bias_base",
          $sformatf(
              "%s: table read at offset 0x%0h, expected 0x%0h",
              what,
              reads.other_offsets[i],
              table_line_offset(
                  base, page
              ))
      ));
    end
  endtask

  virtual task body();
    sea_axi_item item;
    logic [31:0] value;
    longint unsigned base;
    open_device_window();
    reads.clear();
    expect_fetch(TABLE_OFFSET, 0, 0, "first miss");

    // low half only, not line aligned
    base = TABLE_OFFSET + 64'h2008;
    move_table(base, 1'b0);
    expect_fetch(base, 0, 1, "BIAS_BASE_LO written");

    // writes to other registers leave the cached table entry in place
    reads.clear();
    env.apb.read_ok(REG_PF_CTRL, value);
    env.apb.write_ok(REG_PF_CTRL, value);
    env.apb.write_ok(REG_HOST_BASE_LO, 32'(env.window_base));
    env.apb.write_ok(REG_HOST_LIMIT_LO, 32'(env.window_limit));
    env.apb.write_ok(REG_FLIP_PAGE_LO, 32'(DEV_BASE + 1));
    env.apb.write_ok(REG_FLIP_PAGE_HI, 32'((DEV_BASE + 1) >> 32));
    env.apb.write_ok(REG_ERR_STATUS, 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'h7);
    for (int unsigned page = 0; page < DEV_PAGES; page++) begin
      load_line(port_of(page), device_line(page, 2), item);
    end
    env.quiesce();
    void'(sea_tb_report::check(
        reads.other_offsets.size() == 0 && reads.data_reads >= DEV_PAGES,
        "dir_bias_base",
        $sformatf(
            "after writes to other registers: %0d table reads (first at 0x%0h) and %0d line reads, expected none and at least %0d",
            reads.other_offsets.size(),
            reads.other_offsets.size() != 0 ? reads.other_offsets[0] : 0,
            reads.data_reads,
            DEV_PAGES)
    ));

    // both halves, above 4 GiB
    base = 64'h1_0000_0040;
    move_table(base, 1'b1);
    expect_fetch(base, 3, 3, "BIAS_BASE_LO and HI written");
    env.host.peer.set_pool(touched);
    finish();
  endtask
endclass
