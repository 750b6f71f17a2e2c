typedef enum int {
  ECC_DATA_SINGLE,
  ECC_DATA_DOUBLE_CLEAN,
  ECC_DATA_DOUBLE_DIRTY,
  ECC_TAG_SINGLE,
  ECC_TAG_DOUBLE_FIRST,
  ECC_TAG_DOUBLE_BOTH
} ecc_kind_e;

// injections into every tag and data array during random traffic and flushes
class sea_test_rnd_ecc extends sea_test_maint_base;
  int unsigned operations_per_episode = 30;
  sea_traffic traffic;
  logic [LINE_ADDR_W-1:0] readback[$];
  int unsigned expected_ce;
  int unsigned expected_ue;
  int unsigned injected[6];
  int unsigned dirty_double_seen;

  function new(sea_tb_env env);
    super.new(env);
    budget = 1500000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    home.fixed_latency = 1'b0;
    home.delay_max = '{120, 40, 120, 40};
    home.retry_percent = 5;

    // a raced snoop to a target line would drop it, and with it the injected error
    home.snoop_race_percent = 0;
    home.grant_e_percent = 100;
    env.host.peer.issue_percent = 8;
    foreach (env.masters[p]) begin
      env.masters[p].rready_pct = 75;
      env.masters[p].bready_pct = 75;
    end
  endfunction

  // targets sit in sets that the pool does not use, one fresh line per episode
  function logic [LINE_ADDR_W-1:0] target_line(int unsigned episode, int unsigned bank);
    return env.pool_base[AXI_ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'((32 + episode) *
                                                                 sea_tb_cfg::banks + bank);
  endfunction

  function void build_pool();
    traffic = new(env);
    for (int unsigned i = 0; i < 8; i++) begin
      traffic.lines.push_back(env.contiguous_line(i));
      traffic.burst_lines.push_back(env.contiguous_line(i));
    end
    for (int unsigned i = 0; i < sea_tb_cfg::ways + 2; i++) begin
      traffic.lines.push_back(env.conflict_line(i));
    end
    foreach (traffic.lines[i]) begin
      env.model.init_line(traffic.lines[i]);
      readback.push_back(traffic.lines[i]);
    end
  endfunction

  // the peer stays off until the injection is applied, so no snoop writes a tag meanwhile
  task settle();
    env.quiesce();
    env.wait_cycles(64);
  endtask

  // counts since reset against every error this test caused
  task check_totals(string what);
    logic [31:0] ce;
    logic [31:0] ue;
    error_counts(ce, ue);
    void'(sea_tb_report::check(
        ce == expected_ce && ue == expected_ue,
        "test",
        $sformatf(
            "%s: ERR_CE_COUNT %0d ERR_UE_COUNT %0d, expected %0d and %0d",
            what,
            ce,
            ue,
            expected_ce,
            expected_ue)
    ));
  endtask

  task arm(ecc_kind_e kind, int unsigned bank, int unsigned word, string what);
    int unsigned bit0;
    int unsigned bit1;
    bit data_target;
    data_target = kind inside {ECC_DATA_SINGLE, ECC_DATA_DOUBLE_CLEAN, ECC_DATA_DOUBLE_DIRTY};

    // tag bit numbers stay below the smallest tag code width
    bit0 = $urandom % (data_target ? DATA_CODE_W : 24);
    bit1 = (bit0 + $urandom_range(1, (data_target ? DATA_CODE_W : 24) - 1)) %
        (data_target ? DATA_CODE_W : 24);
    inject(data_target, !(kind inside {ECC_DATA_SINGLE, ECC_TAG_SINGLE}),
           kind == ECC_TAG_DOUBLE_BOTH, bit0, bit1, bank, word);
    sea_tb_report::info(
        "test", $sformatf(
        "%s: %s into bank %0d word %0d bits %0d %0d", what, kind.name(), bank, word, bit0, bit1));
  endtask

  task episode(int unsigned index, int unsigned bank, ecc_kind_e kind, bit by_flush);
    logic [LINE_ADDR_W-1:0] target;
    logic [LINE_W-1:0] data;
    logic [31:0] status;
    logic [31:0] syndrome;
    logic [31:0] irq_status;
    longint unsigned poisoned_before;
    int unsigned word;
    bit applied;
    bit done;
    bit uncorrectable;
    err_type_e logged;
    string what;
    sea_axi_item item;

    target = target_line(index, bank);
    word   = $urandom % WORDS_PER_LINE;
    what   = $sformatf("episode %0d", index);
    env.model.init_line(target);
    settle();
    clear_error_log();
    check_totals({what, " before injection"});

    // the injection lands on the only write in the bank while everything is quiet
    if (kind inside {ECC_DATA_SINGLE, ECC_DATA_DOUBLE_DIRTY}) begin
      store_data(port_of(index), target, data);
      arm(kind, bank, word, what);
      store_data(port_of(index + 1), target, data);
    end else begin
      arm(kind, bank, word, what);
      load_line(port_of(index), target, item);
    end
    wait_injected(applied);
    void'(sea_tb_report::check(applied, "test", $sformatf("%s: injection never applied", what)));
    if (!applied) begin
      return;
    end
    injected[kind]++;
    env.host.peer.enabled = 1'b1;
    poisoned_before = env.watch.poisoned_writeback_beats;

    // the error is found while traffic, snoops and a flush of the pool run
    fork
      traffic.run(operations_per_episode);
      begin
        if (!by_flush) begin
          maint.run_range(index % 2 ? MAINT_CLEAN : MAINT_CLEAN_INV, env.contiguous_line(0), 8, {
                          what, " pool flush"}, done);
        end
      end
      begin
        env.wait_cycles($urandom_range(10, 200));
        if (kind == ECC_DATA_DOUBLE_DIRTY && by_flush) begin
          maint.run_range(MAINT_CLEAN, target, 1, {what, " clean of the bad line"}, done);
        end else if (kind == ECC_DATA_DOUBLE_DIRTY) begin
          item = env.load_item({target, 6'd0}, 2);
          item.allowed_resp.push_back(2'(RESP_SLVERR));
          env.run_item(port_of(index + 2), item);
        end else begin
          load_line(port_of(index + 2), target, item);
        end
      end
    join
    settle();

    uncorrectable = kind inside {ECC_DATA_DOUBLE_CLEAN, ECC_DATA_DOUBLE_DIRTY, ECC_TAG_DOUBLE_BOTH};
    case (kind)
      ECC_DATA_SINGLE: logged = ERR_DATA_CE;
      ECC_DATA_DOUBLE_CLEAN, ECC_DATA_DOUBLE_DIRTY: logged = ERR_DATA_UE;
      ECC_TAG_DOUBLE_BOTH: logged = ERR_TAG_UE;
      default: logged = ERR_TAG_CE;
    endcase
    if (uncorrectable) begin
      expected_ue++;
    end else begin
      expected_ce++;
    end
    check_totals(what);
    expect_error_record(logged, target, what);
    env.apb.read_ok(REG_ERR_STATUS, status);
    void'(sea_tb_report::check(
        !status[1], "test", $sformatf("%s: OVERFLOW set, more than one error event", what)
    ));
    if (logged inside {ERR_DATA_CE, ERR_DATA_UE}) begin
      env.apb.read_ok(REG_ERR_SYNDROME, syndrome);
      void'(sea_tb_report::check(
          syndrome[11:8] == 4'(word),
          "test",
          $sformatf(
              "%s: ERR_SYNDROME word %0d, expected %0d", what, syndrome[11:8], word)
      ));
    end
    env.apb.read_ok(REG_IRQ_STATUS, irq_status);
    void'(sea_tb_report::check(
        irq_status[1] == uncorrectable,
        "test",
        $sformatf(
            "%s: IRQ_STATUS.UE %0d for %s", what, irq_status[1], logged.name())
    ));

    if (kind == ECC_DATA_DOUBLE_DIRTY) begin
      dirty_double_seen++;
      void'(sea_tb_report::check(
          env.model.line_poisoned.exists(
              target
          ) && env.watch.poisoned_writeback_beats == poisoned_before + 2,
          "test",
          $sformatf(
              "%s: %0d poisoned writeback beats, home poison %0d",
              what,
              env.watch.poisoned_writeback_beats - poisoned_before,
              env.model.line_poisoned.exists(
                  target
              ))
      ));
      return;
    end

    // corrected, scrubbed or refetched: the next read finds nothing
    env.host.peer.enabled = 1'b1;
    load_line(port_of(index + 3), target, item);
    env.wait_cycles(8);
    check_totals({what, " on a second read"});
    readback.push_back(target);
  endtask

  virtual task body();
    int unsigned episodes;
    ecc_kind_e   data_kinds[3] = '{ECC_DATA_SINGLE, ECC_DATA_DOUBLE_CLEAN, ECC_DATA_DOUBLE_DIRTY};
    ecc_kind_e   tag_kinds [3] = '{ECC_TAG_SINGLE, ECC_TAG_DOUBLE_FIRST, ECC_TAG_DOUBLE_BOTH};
    maint.start();
    build_pool();
    env.host.peer.set_pool(traffic.lines);
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h3);
    maint.check_irq_pin = 1'b0;

    // a data and a tag injection into every bank, each kind at least twice
    episodes = 2 * sea_tb_cfg::banks > 12 ? 2 * sea_tb_cfg::banks : 12;
    for (int unsigned e = 0; e < episodes; e++) begin
      ecc_kind_e kind;
      kind = e % 2 == 0 ? data_kinds[(e/2)%3] : tag_kinds[(e/2)%3];
      episode(e, (e / 2) % sea_tb_cfg::banks, kind,
              kind == ECC_DATA_DOUBLE_DIRTY && dirty_double_seen % 2 == 1);
    end
    check_totals("end of the injections");
    foreach (injected[k]) begin
      ecc_kind_e kind;
      kind = ecc_kind_e'(k);
      void'(sea_tb_report::check(
          injected[k] >= 2, "test", $sformatf("%s injected %0d times", kind.name(), injected[k])
      ));
    end
    figure("rnd_ecc_injections", real'(expected_ce + expected_ue), "errors");
    env.final_readback(readback);
  endtask
endclass
