// injected errors through the registers, with their log, counts and data outcome
virtual class sea_test_error_base extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent   = 0;
    env.host.home.grant_e_percent = 100;
  endfunction

  task expect_applied(string what);
    bit applied;
    wait_injected(applied);
    void'(sea_tb_report::check(applied, "test", $sformatf("%s: injection never applied", what)));
  endtask

  task expect_counts(logic [31:0] ce_before, logic [31:0] ue_before, int unsigned ce_added,
                     int unsigned ue_added, string what);
    logic [31:0] ce;
    logic [31:0] ue;
    error_counts(ce, ue);
    void'(sea_tb_report::check(
        ce == ce_before + ce_added && ue == ue_before + ue_added,
        "test",
        $sformatf(
            "%s: counts CE %0d UE %0d, expected CE %0d UE %0d",
            what,
            ce,
            ue,
            ce_before + ce_added,
            ue_before + ue_added)
    ));
  endtask

  function sea_axi_item expect_resp(sea_axi_item item, axi_resp_e resp);
    item.allowed_resp.delete();
    item.allowed_resp.push_back(2'(resp));
    return item;
  endfunction
endclass

// every injected single-bit error corrected and scrubbed, every double-bit error logged
class sea_test_dir_ecc_inject extends sea_test_error_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    sea_axi_item item;
    logic [31:0] ce;
    logic [31:0] ue;
    logic [31:0] syndrome;
    logic [31:0] irq_status;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned bank;
    int unsigned word;
    string what;

    env.apb.write_ok(REG_IRQ_ENABLE, 32'h2);

    // data, single bit: corrected on read, scrubbed so the next read is clean
    for (int unsigned k = 0; k < 8; k++) begin
      bank = k % sea_tb_cfg::banks;
      word = (k * 5) % WORDS_PER_LINE;
      line = fresh_line(k, bank);
      what = $sformatf("data single bit %0d", k);
      env.model.init_line(line);
      load_line(0, line, item);
      clear_error_log();
      error_counts(ce, ue);
      inject(1'b1, 1'b0, 1'b0, (k * 7) % DATA_CODE_W, 0, bank, word);
      store_line(port_of(k), line, random_line(), item);
      expect_applied(what);
      load_line(port_of(k + 1), line, item);
      expect_counts(ce, ue, 1, 0, what);
      expect_error_record(ERR_DATA_CE, line, what);
      env.apb.read_ok(REG_ERR_SYNDROME, syndrome);
      void'(sea_tb_report::check(
          syndrome[11:8] == 4'(word),
          "test",
          $sformatf(
              "%s: ERR_SYNDROME word %0d, expected %0d", what, syndrome[11:8], word)
      ));
      load_line(port_of(k + 2), line, item);
      expect_counts(ce, ue, 1, 0, {what, " after scrub"});
    end

    // data, double bit on a clean line: logged, refetched, correct data
    for (int unsigned k = 0; k < 4; k++) begin
      bank = k % sea_tb_cfg::banks;
      line = fresh_line(20 + k, bank);
      what = $sformatf("data double bit %0d", k);
      env.model.init_line(line);
      clear_error_log();
      error_counts(ce, ue);
      inject(1'b1, 1'b1, 1'b0, k + 1, k + 9, bank, k);
      load_line(port_of(k), line, item);
      expect_applied(what);
      load_line(port_of(k + 1), line, item);
      load_line(port_of(k + 2), line, item);
      expect_counts(ce, ue, 0, 1, what);
      expect_error_record(ERR_DATA_UE, line, what);
      env.apb.read_ok(REG_IRQ_STATUS, irq_status);
      void'(sea_tb_report::check(
          irq_status[1] && env.apb.vif.irq === 1'b1,
          "test",
          $sformatf(
              "%s: IRQ_STATUS 0x%0h irq %b", what, irq_status, env.apb.vif.irq)
      ));
    end

    // tag, single bit: corrected, rewritten, the access replays and hits
    for (int unsigned k = 0; k < 4; k++) begin
      bank = k % sea_tb_cfg::banks;
      line = fresh_line(30 + k, bank);
      what = $sformatf("tag single bit %0d", k);
      env.model.init_line(line);
      clear_error_log();
      error_counts(ce, ue);
      inject(1'b0, 1'b0, 1'b0, k * 2 + 1, 0, bank, 0);
      load_line(port_of(k), line, item);
      expect_applied(what);
      load_line(port_of(k + 1), line, item);
      load_line(port_of(k + 2), line, item);
      expect_counts(ce, ue, 1, 0, what);
      expect_error_record(ERR_TAG_CE, line, what);
    end
    env.final_readback(touched);
  endtask
endclass

// a poisoned writeback of a dirty line comes back poisoned on reload
class sea_test_dir_poison_reload extends sea_test_error_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    sea_axi_item item;
    logic [31:0] ce;
    logic [31:0] ue;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned bank;
    string what;
    for (int unsigned k = 0; k < 3; k++) begin
      bank = k % sea_tb_cfg::banks;
      line = fresh_line(40 + k, bank);
      what = $sformatf("poisoned line %0d", k);
      env.model.init_line(line);
      store_line(port_of(k), line, random_line(), item);
      clear_error_log();
      error_counts(ce, ue);
      inject(1'b1, 1'b1, 1'b0, 3, 17, bank, 5);
      store_line(port_of(k), line, random_line(), item);
      expect_applied(what);

      // the read meets the error on a dirty line: SLVERR, written back poisoned
      item = expect_resp(env.load_item({line, 6'd0}, 2), RESP_SLVERR);
      env.run_item(port_of(k + 1), item);
      expect_error_record(ERR_DATA_UE, line, what);
      env.wait_cycles(200);
      void'(sea_tb_report::check(
          env.model.line_poisoned.exists(
              line
          ),
          "test",
          $sformatf(
              "%s: no poisoned writeback reached the home", what)
      ));

      // reload and store both meet the poison
      item = expect_resp(env.load_item({line, 6'd32}), RESP_SLVERR);
      env.run_item(port_of(k + 2), item);
      item = expect_resp(env.store_item({line, 6'd0}, random_beat()), RESP_SLVERR);
      env.run_item(port_of(k + 3), item);
      item = expect_resp(env.load_item({line, 6'd0}), RESP_SLVERR);
      env.run_item(port_of(k), item);
      error_counts(ce, ue);
      void'(sea_tb_report::check(
          ue >= 3,
          "test",
          $sformatf(
              "%s: UE count %0d after an error and two poison hits", what, ue)
      ));
    end
  endtask
endclass

// an uncorrectable error on a dirty victim leaves as a poisoned writeback
class sea_test_dir_dirty_victim_dbe extends sea_test_error_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    sea_axi_item item;
    sea_axi_item fillers[$];
    logic [31:0] ce;
    logic [31:0] ue;
    logic [LINE_ADDR_W-1:0] line;
    longint unsigned poisoned_before;
    int unsigned bank;
    int unsigned set;
    string what;
    for (int unsigned k = 0; k < 3; k++) begin
      bank = k % sea_tb_cfg::banks;
      set  = 60 + k;
      line = env.conflict_line(0, bank, set);
      what = $sformatf("dirty victim %0d", k);
      env.model.init_line(line);
      store_line(port_of(k), line, random_line(), item);
      clear_error_log();
      error_counts(ce, ue);
      inject(1'b1, 1'b1, 1'b0, 2, 30, bank, 11);
      store_line(port_of(k), line, random_line(), item);
      expect_applied(what);
      poisoned_before = env.watch.poisoned_writeback_beats;

      // evict it
      for (int unsigned i = 1; i <= sea_tb_cfg::ways; i++) begin
        env.model.init_line(env.conflict_line(i, bank, set));
        item = env.load_item({env.conflict_line(i, bank, set), 6'd0}, 2);
        env.masters[port_of(i)].post(item);
        fillers.push_back(item);
      end
      foreach (fillers[i]) begin
        fillers[i].wait_done();
      end
      fillers.delete();
      env.wait_cycles(200);
      void'(sea_tb_report::check(
          env.watch.poisoned_writeback_beats == poisoned_before + 2,
          "test",
          $sformatf(
              "%s: %0d poisoned writeback beats",
              what,
              env.watch.poisoned_writeback_beats - poisoned_before)
      ));
      expect_counts(ce, ue, 0, 1, what);
      expect_error_record(ERR_DATA_UE, line, what);
      item = expect_resp(env.load_item({line, 6'd0}, 2), RESP_SLVERR);
      env.run_item(port_of(k + 1), item);
    end
  endtask
endclass

// two same-id stores to a line whose tag holds a single-bit error
class sea_test_dir_store_replay_order extends sea_test_error_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
    end
  endfunction

  virtual task body();
    sea_axi_item item;
    sea_axi_item first;
    sea_axi_item middle;
    sea_axi_item second;
    logic [31:0] ce;
    logic [31:0] ue;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned bank;
    int unsigned port;
    string what;
    for (int unsigned k = 0; k < 6; k++) begin
      bank = k % sea_tb_cfg::banks;
      port = port_of(k);
      line = fresh_line(50 + k, bank);
      what = $sformatf("store order %0d", k);
      env.model.init_line(line);
      load_line(port, line, item);
      clear_error_log();
      error_counts(ce, ue);

      // the store that makes the line modified writes the bad tag
      inject(1'b0, 1'b0, 1'b0, k + 1, 0, bank, 0);
      item = env.store_item({line, 6'd32}, random_beat(), 32'h0000_ff00);
      env.run_item(port, item);
      expect_applied(what);

      // first store, a read, second store: one id, one line
      first = env.store_item({line, 6'd0}, random_beat());
      middle = env.load_item({line, 6'd0});
      second = env.store_item({line, 6'd0}, random_beat());
      first.id = 6'd5;
      first.id_fixed = 1'b1;
      middle.id = 6'd5;
      middle.id_fixed = 1'b1;
      second.id = 6'd5;
      second.id_fixed = 1'b1;
      env.masters[port].post(first);
      env.masters[port].post(middle);
      env.masters[port].post(second);
      second.wait_done();
      middle.wait_done();
      void'(sea_tb_report::check(
          middle.rdata[0] == first.wdata[0],
          "test",
          $sformatf(
              "%s: the read between the stores saw other data", what)
      ));
      load_line(port_of(k + 1), line, item);
      void'(sea_tb_report::check(
          item.rdata[0] == second.wdata[0],
          "test",
          $sformatf(
              "%s: the line holds other data than the second store", what)
      ));
      expect_counts(ce, ue, 1, 0, what);
      expect_error_record(ERR_TAG_CE, line, what);
    end
    env.final_readback(touched);
  endtask
endclass

// double-bit tag errors: one copy is repaired with the dirty data kept, two copies are logged
class sea_test_dir_tag_dbe_dirty extends sea_test_error_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    sea_axi_item item;
    sea_axi_item stored;
    logic [31:0] ce;
    logic [31:0] ue;
    logic [31:0] irq_status;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned bank;
    string what;

    env.apb.write_ok(REG_IRQ_ENABLE, 32'h2);
    for (int unsigned k = 0; k < 4; k++) begin
      bank = k % sea_tb_cfg::banks;
      line = fresh_line(60 + k, bank);
      what = $sformatf("tag double bit, first copy, %0d", k);
      env.model.init_line(line);
      load_line(port_of(k), line, item);
      clear_error_log();
      error_counts(ce, ue);
      inject(1'b0, 1'b1, 1'b0, k + 1, k + 4, bank, 0);
      store_line(port_of(k), line, random_line(), stored);
      expect_applied(what);
      load_line(port_of(k + 1), line, item);
      void'(sea_tb_report::check(
          item.rdata[0] == stored.wdata[0] && item.rdata[1] == stored.wdata[1],
          "test",
          $sformatf(
              "%s: dirty data not kept", what)
      ));
      expect_counts(ce, ue, 1, 0, what);
      expect_error_record(ERR_TAG_CE, line, what);
    end

    // both copies on a clean line: logged, interrupt, the line refetched
    for (int unsigned k = 0; k < 2; k++) begin
      bank = k % sea_tb_cfg::banks;
      line = fresh_line(70 + k, bank);
      what = $sformatf("tag double bit, both copies, %0d", k);
      env.model.init_line(line);
      clear_error_log();
      error_counts(ce, ue);
      inject(1'b0, 1'b1, 1'b1, k + 1, k + 4, bank, 0);
      load_line(port_of(k), line, item);
      expect_applied(what);
      load_line(port_of(k + 1), line, item);
      expect_counts(ce, ue, 0, 1, what);
      expect_error_record(ERR_TAG_UE, line, what);
      env.apb.read_ok(REG_IRQ_STATUS, irq_status);
      void'(sea_tb_report::check(
          irq_status[1], "test", $sformatf("%s: IRQ_STATUS.UE not set", what)
      ));
    end
    env.final_readback(touched);
  endtask
endclass

// two same-id stores to a line whose older one finds no free mshr in its bank
class sea_test_dir_store_reject_order extends sea_test_error_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 300000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    super.configure();
    home = env.host.home;
    home.grant_e_percent = 0;
    home.fixed_latency = 1'b0;
    home.delay_min = '{150, 1, 150, 1};
    home.delay_max = '{220, 4, 220, 4};
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
      env.masters[p].rready_pct = 100;
      env.masters[p].bready_pct = 100;
      env.masters[p].max_reads  = 32;
      env.masters[p].id_count   = 32;
    end
  endfunction

  function int unsigned bank_requests(int unsigned bank, longint since);
    int unsigned count;
    count = 0;
    foreach (env.watch.requests[r]) begin
      if (env.watch.requests[r].cycle >= since && env.watch.requests[r].tag.victim == 1'b0 &&
          int'(env.watch.requests[r].tag.bank) == bank) begin
        count++;
      end
    end
    return count;
  endfunction

  virtual task body();
    sea_axi_item item;
    sea_axi_item fillers[$];
    sea_axi_item first;
    sea_axi_item middle;
    sea_axi_item second;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned bank;
    int unsigned port;
    int unsigned per_bank;
    int unsigned busy_seen;
    longint since;
    string what;
    per_bank = sea_tb_cfg::mshrs / sea_tb_cfg::banks;
    for (int unsigned k = 0; k < 10; k++) begin
      bank = k % sea_tb_cfg::banks;
      port = port_of(k);
      line = fresh_line(600 + k, bank);
      what = $sformatf("store order without an mshr %0d", k);
      env.model.init_line(line);
      touch(line);

      // odd rounds hold the line shared, so the stores need an upgrade
      if (k % 2) begin
        load_line(port, line, item);
      end

      // every mshr of the bank waits for a slow grant
      since = longint'(sea_tb_report::cycle);
      for (int unsigned i = 0; i < per_bank; i++) begin
        logic [LINE_ADDR_W-1:0] filler;
        filler = fresh_line(2000 + k * 128 + i, bank);
        env.model.init_line(filler);
        item = env.load_item({filler, 6'd0}, 2);
        env.masters[port_of(k+1+i)].post(item);
        fillers.push_back(item);
      end
      busy_seen = 0;
      repeat (400) begin
        busy_seen = bank_requests(bank, since);
        if (busy_seen >= per_bank) begin
          break;
        end
        @(posedge env.ctrl.clk);
      end
      void'(sea_tb_report::check(
          busy_seen >= per_bank,
          "test",
          $sformatf(
              "%s: only %0d of %0d mshrs of bank %0d busy", what, busy_seen, per_bank, bank)
      ));
      env.wait_cycles(k * 7 % 40);

      // first store, a read, second store: one id, one line
      first = env.store_item({line, 6'd0}, random_beat());
      middle = env.load_item({line, 6'd0});
      second = env.store_item({line, 6'd0}, random_beat());
      first.id = 6'd40;
      first.id_fixed = 1'b1;
      middle.id = 6'd40;
      middle.id_fixed = 1'b1;
      second.id = 6'd40;
      second.id_fixed = 1'b1;
      env.masters[port].post(first);
      env.masters[port].post(middle);
      env.masters[port].post(second);
      second.wait_done();
      middle.wait_done();
      void'(sea_tb_report::check(
          middle.rdata[0] == first.wdata[0],
          "test",
          $sformatf(
              "%s: the read between the stores saw other data", what)
      ));
      load_line(port_of(k + 1), line, item);
      void'(sea_tb_report::check(
          item.rdata[0] == second.wdata[0],
          "test",
          $sformatf(
              "%s: the line holds other data than the second store", what)
      ));
      foreach (fillers[i]) begin
        fillers[i].wait_done();
      end
      fillers.delete();
    end
    env.final_readback(touched);
  endtask
endclass

// a scrub on the next victim way while a store to its line and a miss to its set arrive
class sea_test_dir_scrub_evict extends sea_test_error_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 300000;
  endfunction

  virtual function void configure();
    super.configure();
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
    end
  endfunction

  virtual task body();
    sea_axi_item item;
    sea_axi_item reader;
    sea_axi_item writer;
    sea_axi_item miss;
    logic [31:0] ce;
    logic [31:0] ue;
    logic [31:0] ce_after;
    logic [31:0] ue_after;
    logic [LINE_ADDR_W-1:0] target;
    logic [LINE_ADDR_W-1:0] incoming;
    logic [AXI_STRB_W-1:0] lanes;
    int unsigned bank;
    int unsigned set;
    int unsigned word;
    string what;
    for (int unsigned k = 0; k < 16; k++) begin
      bank = k % sea_tb_cfg::banks;
      set = 80 + k;
      word = (k * 5) % WORDS_PER_LINE;
      what = $sformatf("scrub on the victim way %0d", k);
      target = env.conflict_line(0, bank, set);
      incoming = env.conflict_line(sea_tb_cfg::ways + k, bank, set);

      // a full set of dirty lines; the target takes a single-bit error in one word
      for (int unsigned i = 1; i < sea_tb_cfg::ways; i++) begin
        env.model.init_line(env.conflict_line(i, bank, set));
        store_line(port_of(i), env.conflict_line(i, bank, set), random_line(), item);
      end
      env.model.init_line(target);
      env.model.init_line(incoming);
      store_line(port_of(k), target, random_line(), item);
      inject(1'b1, 1'b0, 1'b0, (k * 3 + 1) % DATA_CODE_W, 0, bank, word);
      store_line(port_of(k), target, random_line(), item);
      expect_applied(what);

      // every other way used after it, so the target is the next victim
      for (int unsigned i = 1; i < sea_tb_cfg::ways; i++) begin
        load_line(port_of(i), env.conflict_line(i, bank, set), item);
      end
      clear_error_log();
      error_counts(ce, ue);

      // the read finds the error and schedules the scrub; a store to the bad word and a miss follow
      lanes  = AXI_STRB_W'(32'hf) << ((word % 8) * 4);
      reader = env.load_item({target, 6'(word / 8 * 32)});
      writer = env.store_item({target, 6'(word / 8 * 32)}, random_beat(), lanes);
      miss   = env.load_item({incoming, 6'd0}, 2);
      env.masters[port_of(k)].post(reader);
      wait (reader.issue_cycle >= 0);
      env.wait_cycles(k % 3);
      env.masters[port_of(k+1)].post(writer);
      env.wait_cycles(k / 3 % 3);
      env.masters[port_of(k+2)].post(miss);
      reader.wait_done();
      writer.wait_done();
      miss.wait_done();
      env.wait_cycles(60);

      load_line(port_of(k + 3), target, item);
      void'(sea_tb_report::check(
          (item.rdata[word/8] & mask_bits(
              lanes
          )) == (writer.wdata[0] & mask_bits(
              lanes
          )),
          "test",
          $sformatf(
              "%s: word %0d lost the store made while its scrub was due", what, word)
      ));
      error_counts(ce_after, ue_after);
      void'(sea_tb_report::check(
          ue_after == ue && ce_after - ce <= 2,
          "test",
          $sformatf(
              "%s: counts CE %0d UE %0d, expected at most two corrected events and no other",
              what,
              ce_after - ce,
              ue_after - ue)
      ));
      touch(incoming);
    end
    env.final_readback(touched);
  endtask

  function logic [AXI_DATA_W-1:0] mask_bits(logic [AXI_STRB_W-1:0] lanes);
    logic [AXI_DATA_W-1:0] bits;
    for (int unsigned i = 0; i < AXI_STRB_W; i++) begin
      bits[i*8+:8] = {8{lanes[i]}};
    end
    return bits;
  endfunction
endclass
