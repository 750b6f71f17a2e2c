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
