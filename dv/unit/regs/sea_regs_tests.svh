// register tests through APB, expected values from the register map and field tables
class sea_regs_tests;
  sea_regs_env env;
  sea_regs_map map;

  function new(sea_regs_env env);
    this.env = env;
    map = new(
        env.capacity,
        env.ways,
        env.banks,
        env.device_mem,
        env.ports,
        env.mshrs,
        env.engines,
        env.walkers
    );
  endfunction

  function logic [31:0] visible(sea_reg_entry entry, logic [31:0] value);
    if (entry.device_only && !env.device_mem) return '0;
    return value & entry.mask;
  endfunction

  task expect_read(logic [APB_ADDR_W-1:0] offset, logic [31:0] want, string what);
    logic [31:0] value;
    env.apb.read_ok(offset, value);
    void'(sea_tb_report::check(
        value === want,
        "regs",
        $sformatf(
            "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, offset, value, want)
    ));
  endtask

  task reset_values();
    foreach (map.entries[i]) begin
      sea_reg_entry entry = map.entries[i];
      logic [31:0] want = (entry.device_only && !env.device_mem) ? '0 : entry.reset;
      expect_read(entry.offset, want, {"reset ", entry.name});
    end
  endtask

  task read_write();
    foreach (map.entries[i]) begin
      sea_reg_entry entry = map.entries[i];
      logic [31:0] first;
      logic [31:0] second;
      logic [3:0] strobe;
      logic [31:0] merged;
      bit slverr;
      if (entry.access != ACCESS_RW) continue;
      first = $urandom();
      if (entry.offset == REG_MAINT_CMD) first[31] = 1'b0;
      env.apb.write(entry.offset, first, slverr);
      void'(sea_tb_report::check(!slverr, "regs", {"pslverr on write of ", entry.name}));
      expect_read(entry.offset, visible(entry, first), {"write ", entry.name});
      second = $urandom();
      if (entry.offset == REG_MAINT_CMD) second[31] = 1'b0;
      strobe = 4'($urandom_range(14, 1));
      for (int b = 0; b < 4; b++) merged[8*b+:8] = strobe[b] ? second[8*b+:8] : first[8*b+:8];
      env.apb.write(entry.offset, second, slverr, strobe);
      expect_read(entry.offset, visible(entry, merged), $sformatf(
                  "strobe %b write %s", strobe, entry.name));
    end
    // write-only registers read 0 without error
    expect_read(REG_CNT_CTRL, '0, "CNT_CTRL");
    expect_read(REG_FLIP_CMD, '0, "FLIP_CMD");
  endtask

  task pslverr();
    logic [APB_ADDR_W-1:0] unmapped[$] = '{
        12'h00C,
        12'h018,
        12'h01C,
        12'h048,
        12'h04C,
        12'h058,
        12'h05C,
        12'h078,
        12'h07C,
        12'h090,
        12'h0FC,
        12'h124,
        12'h12C,
        12'h138,
        12'h1F8,
        12'h214,
        12'h218,
        12'h21C,
        12'h23C,
        12'h240,
        12'h3FC,
        12'hFFC,
        12'h001,
        12'h062,
        12'h223,
        12'h1FE
    };
    foreach (unmapped[i]) begin
      logic [31:0] value;
      bit slverr;
      void'(sea_tb_report::check(!map.mapped(unmapped[i]), "regs", "offset list overlaps map"));
      env.apb.read(unmapped[i], value, slverr);
      void'(sea_tb_report::check(
          slverr && value == '0,
          "regs",
          $sformatf(
              "unmapped read 0x%03h: pslverr %0d data 0x%08h", unmapped[i], slverr, value)
      ));
      env.apb.write(unmapped[i], $urandom(), slverr);
      void'(sea_tb_report::check(
          slverr, "regs", $sformatf("unmapped write 0x%03h without pslverr", unmapped[i])
      ));
    end
    foreach (map.entries[i]) begin
      sea_reg_entry entry = map.entries[i];
      bit slverr;
      if (entry.access == ACCESS_RO) begin
        env.apb.write(entry.offset, $urandom(), slverr);
        void'(sea_tb_report::check(
            slverr, "regs", {"write to read-only ", entry.name, " without pslverr"}
        ));
        expect_read(entry.offset, (entry.device_only && !env.device_mem) ? '0 : entry.reset, {
                    "after write to ", entry.name});
      end else if (entry.access == ACCESS_W1C || entry.access == ACCESS_WC) begin
        env.apb.write(entry.offset, 32'h0, slverr);
        void'(sea_tb_report::check(!slverr, "regs", {"pslverr on write to ", entry.name}));
      end
    end
  endtask

  // uncorrectable error report: log, UE interrupt, registered pin, write-one-to-clear
  task w1c_irq();
    err_report_t report;
    logic [31:0] value;
    report      = '0;
    report.kind = ERR_DATA_UE;
    report.line = LINE_ADDR_W'(42'h123_4567);
    report.bank = BANK_IDX_W'(env.banks - 1);
    @(posedge env.tb.clk);
    env.tb.err          <= report;
    env.tb.err_valid[0] <= 1'b1;
    @(posedge env.tb.clk);
    env.tb.err_valid <= '0;
    repeat (3) @(posedge env.tb.clk);
    expect_read(REG_IRQ_STATUS, 32'h2, "UE event");
    expect_read(REG_ERR_STATUS, 32'h5, "UE event");
    expect_read(REG_ERR_UE_COUNT, 32'h1, "UE event");
    expect_read(REG_ERR_TYPE, 32'(ERR_DATA_UE), "UE event");
    void'(sea_tb_report::check(env.apb.vif.irq === 1'b0, "regs", "irq high while disabled"));
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h2);
    repeat (2) @(posedge env.tb.clk);
    void'(sea_tb_report::check(env.apb.vif.irq === 1'b1, "regs", "irq low with UE enabled"));
    env.apb.write_ok(REG_IRQ_STATUS, 32'h5);
    expect_read(REG_IRQ_STATUS, 32'h2, "writing other bits");
    env.apb.write_ok(REG_IRQ_STATUS, 32'h2);
    expect_read(REG_IRQ_STATUS, 32'h0, "W1C of UE");
    repeat (2) @(posedge env.tb.clk);
    void'(sea_tb_report::check(env.apb.vif.irq === 1'b0, "regs", "irq high after clear"));
    env.apb.write_ok(REG_ERR_UE_COUNT, 32'h0);
    expect_read(REG_ERR_UE_COUNT, 32'h0, "WC of ERR_UE_COUNT");
    env.apb.write_ok(REG_ERR_STATUS, 32'h1);
    expect_read(REG_ERR_STATUS, 32'h0, "W1C of ERR_STATUS");
  endtask

  // random pulses on every source, counted by the model and compared after the pipeline drains
  task drive_counts(int unsigned cycles, bit saturate, ref longint unsigned count[string]);
    int unsigned sources = env.banks + 2;
    foreach (count[k]) count[k] = 0;
    for (int unsigned c = 0; c < cycles; c++) begin
      logic [MAX_BANKS+1:0] pulses[6];
      logic [MAX_BANKS+1:0][15:0] hidden;
      bank_events_t [MAX_BANKS-1:0] events;
      hidden = '0;
      events = '0;
      for (int k = 0; k < 6; k++) pulses[k] = '0;
      // the five bank events and the hidden cycles come from the banks, drops also from the
      // stride unit and the walkers
      for (int s = 0; s < sources; s++) begin
        for (int k = 0; k < 6; k++) begin
          if (k == 5 || s < env.banks) pulses[k][s] = saturate ? 1'b0 : 1'($urandom_range(1));
        end
        if (s < env.banks) begin
          hidden[s] = saturate ? 16'hffff : (($urandom_range(3) == 0) ? 16'($urandom()) : 16'h0);
        end
        count["issued"] += pulses[0][s];
        count["used"] += pulses[1][s];
        count["late"] += pulses[2][s];
        count["unused"] += pulses[3][s];
        count["demand_miss"] += pulses[4][s];
        count["dropped"] += pulses[5][s];
        count["hidden"] += hidden[s];
      end
      for (int b = 0; b < env.banks; b++) begin
        events[b] = saturate ? '0 : 5'($urandom());
        count["hit"] += events[b].hit;
        count["miss"] += events[b].miss;
        count["snoop"] += events[b].snoop;
        count["writeback"] += events[b].writeback;
        count["retry"] += events[b].retry;
      end
      @(posedge env.tb.clk);
      env.tb.pf_issued      <= pulses[0];
      env.tb.pf_used        <= pulses[1];
      env.tb.pf_late        <= pulses[2];
      env.tb.pf_unused      <= pulses[3];
      env.tb.pf_demand_miss <= pulses[4];
      env.tb.pf_dropped     <= pulses[5];
      env.tb.pf_hidden      <= hidden;
      env.tb.events         <= events;
    end
    @(posedge env.tb.clk);
    env.quiet_inputs();
    repeat (4) @(posedge env.tb.clk);
  endtask

  task check_counts(longint unsigned count[string], string what);
    expect_read(REG_CNT_HIT, 32'(count["hit"]), {what, " CNT_HIT"});
    expect_read(REG_CNT_MISS, 32'(count["miss"]), {what, " CNT_MISS"});
    expect_read(REG_CNT_SNOOP, 32'(count["snoop"]), {what, " CNT_SNOOP"});
    expect_read(REG_CNT_WRITEBACK, 32'(count["writeback"]), {what, " CNT_WRITEBACK"});
    expect_read(REG_CNT_RETRY, 32'(count["retry"]), {what, " CNT_RETRY"});
    expect_read(REG_CNT_PF_ISSUED, 32'(count["issued"]), {what, " CNT_PF_ISSUED"});
    expect_read(REG_CNT_PF_USED, 32'(count["used"]), {what, " CNT_PF_USED"});
    expect_read(REG_CNT_PF_LATE, 32'(count["late"]), {what, " CNT_PF_LATE"});
    expect_read(REG_CNT_PF_UNUSED, 32'(count["unused"]), {what, " CNT_PF_UNUSED"});
    expect_read(REG_CNT_DEMAND_MISS, 32'(count["demand_miss"]), {what, " CNT_DEMAND_MISS"});
    expect_read(REG_CNT_LAT_HIDDEN, 32'(count["hidden"]), {what, " CNT_LAT_HIDDEN"});
    expect_read(REG_CNT_PF_DROPPED, 32'(count["dropped"]), {what, " CNT_PF_DROPPED"});
  endtask

  task counters();
    longint unsigned count[string];
    longint unsigned zero [string];
    drive_counts(300, 1'b0, count);
    check_counts(count, "after traffic");
    env.apb.write_ok(REG_CNT_CTRL, 32'h0);
    check_counts(count, "CNT_CTRL written 0");
    env.apb.write_ok(REG_CNT_CTRL, 32'h1);
    drive_counts(0, 1'b0, zero);
    check_counts(zero, "CNT_CTRL.CLEAR");
    drive_counts(50, 1'b0, count);
    check_counts(count, "after clear and traffic");
  endtask

  // the hidden-cycle counter passes 2^32 and wraps
  task counter_wrap();
    longint unsigned count[string];
    int unsigned cycles = 32'((64'h1_0000_0000 / (64'(env.banks) * 64'hffff)) + 100);
    drive_counts(cycles, 1'b1, count);
    void'(sea_tb_report::check(count["hidden"] > 64'hffff_ffff, "regs", "wrap not reached"));
    check_counts(count, "wrap");
  endtask

  task pf_outputs();
    logic [31:0] control;
    logic [31:0] distance;
    void'(sea_tb_report::check(
        env.tb.pf_stride_enable === 1'b0 &&
                               env.tb.pf_walk_enable === 1'b0 && env.tb.pf_reserve === 8'd4 &&
                               env.tb.pf_walk_timeout === 8'd64 &&
                               env.tb.pf_distance_max === 6'd16 &&
                               env.tb.pf_affinity === 8'd200,
        "regs",
        "prefetch outputs differ from the reset fields"
    ));
    for (int k = 0; k < 8; k++) begin
      control  = $urandom();
      distance = $urandom();
      env.apb.write_ok(REG_PF_CTRL, control);
      env.apb.write_ok(REG_PF_DISTANCE, distance);
      @(posedge env.tb.clk);
      env.tb.pf_latency <= 16'($urandom());
      @(posedge env.tb.clk);
      void'(sea_tb_report::check(
          env.tb.pf_stride_enable === control[0] && env.tb.pf_walk_enable === control[1] &&
          env.tb.pf_reserve === control[11:4] && env.tb.pf_walk_timeout === control[23:16] &&
          env.tb.pf_distance_max === distance[5:0] && env.tb.pf_affinity === distance[15:8],
          "regs",
          $sformatf(
              "prefetch outputs after PF_CTRL 0x%08h PF_DISTANCE 0x%08h", control, distance)
      ));
      expect_read(REG_PF_DISTANCE, {env.tb.pf_latency, distance[15:0] & 16'hff3f},
                  "PF_DISTANCE with latency");
    end
  endtask

  task expect_flip_start(bit want, logic [PAGE_W-1:0] page, bit target, string what);
    bit seen = 1'b0;
    repeat (6) begin
      @(negedge env.tb.clk);
      if (env.tb.flip_start === 1'b1) begin
        void'(sea_tb_report::check(
            !seen && env.tb.flip_page == page && env.tb.flip_target == target,
            "regs",
            $sformatf(
                "%s: start for page 0x%0h target %0d", what, env.tb.flip_page, env.tb.flip_target)
        ));
        seen = 1'b1;
      end
    end
    void'(sea_tb_report::check(
        seen == want, "regs", $sformatf("%s: flip start %0s", what, want ? "missing" : "unexpected")
    ));
  endtask

  task flip_done_pulse();
    @(posedge env.tb.clk);
    env.tb.flip_done <= 1'b1;
    @(posedge env.tb.clk);
    env.tb.flip_done <= 1'b0;
    repeat (2) @(posedge env.tb.clk);
  endtask

  // software flips: window check, one at a time, done, interrupt; none in the H build
  task flip();
    logic [PAGE_W-1:0] base = 36'h1_2345_6000;
    logic [PAGE_W-1:0] limit = 36'h1_2345_6400;
    env.apb.write_ok(REG_DEV_BASE_LO, base[31:0]);
    env.apb.write_ok(REG_DEV_BASE_HI, 32'(base[35:32]));
    env.apb.write_ok(REG_DEV_LIMIT_LO, limit[31:0]);
    env.apb.write_ok(REG_DEV_LIMIT_HI, 32'(limit[35:32]));
    env.apb.write_ok(REG_BIAS_BASE_LO, 32'h8765_4328);
    env.apb.write_ok(REG_FLIP_PAGE_LO, base[31:0]);
    env.apb.write_ok(REG_FLIP_PAGE_HI, 32'(base[35:32]));
    if (!env.device_mem) begin
      fork
        env.apb.write_ok(REG_FLIP_CMD, 32'h8000_0001);
        expect_flip_start(1'b0, '0, 1'b0, "H build");
      join
      flip_done_pulse();
      expect_read(REG_FLIP_STATUS, 32'h0, "H build FLIP_STATUS");
      expect_read(REG_IRQ_STATUS, 32'h0, "H build IRQ_STATUS");
      env.tb.flip_busy <= 1'b1;
      repeat (2) @(posedge env.tb.clk);
      expect_read(REG_STATUS, 32'h0, "H build STATUS");
      return;
    end
    void'(sea_tb_report::check(
        env.tb.flip_bias_base == 45'h8765_4328 >> 3, "regs", "bias base output"
    ));
    fork
      env.apb.write_ok(REG_FLIP_CMD, 32'h8000_0001);
      expect_flip_start(1'b1, base, 1'b1, "flip at the window base");
    join
    expect_read(REG_FLIP_STATUS, 32'h1, "flip running");
    expect_read(REG_STATUS, 32'h8, "flip running STATUS");
    fork
      env.apb.write_ok(REG_FLIP_CMD, 32'h8000_0000);
      expect_flip_start(1'b0, '0, 1'b0, "flip while busy");
    join
    expect_read(REG_FLIP_STATUS, 32'h5, "flip while busy");
    flip_done_pulse();
    expect_read(REG_FLIP_STATUS, 32'h6, "flip done");
    expect_read(REG_IRQ_STATUS, 32'h4, "flip done IRQ_STATUS");
    env.apb.write_ok(REG_FLIP_STATUS, 32'h6);
    env.apb.write_ok(REG_IRQ_STATUS, 32'h4);
    expect_read(REG_FLIP_STATUS, 32'h0, "FLIP_STATUS W1C");
    expect_read(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS.FLIP W1C");
    // the limit is exclusive
    env.apb.write_ok(REG_FLIP_PAGE_LO, limit[31:0]);
    fork
      env.apb.write_ok(REG_FLIP_CMD, 32'h8000_0000);
      expect_flip_start(1'b0, '0, 1'b0, "flip at the limit");
    join
    expect_read(REG_FLIP_STATUS, 32'h4, "flip at the limit");
    env.apb.write_ok(REG_FLIP_STATUS, 32'h4);
    env.apb.write_ok(REG_FLIP_PAGE_LO, limit[31:0] - 1);
    fork
      env.apb.write_ok(REG_FLIP_CMD, 32'h8000_0000);
      expect_flip_start(1'b1, limit - 1, 1'b0, "flip below the limit");
    join
    flip_done_pulse();
    expect_read(REG_FLIP_STATUS, 32'h2, "second flip done");
    // a host-triggered flip shows only in STATUS
    env.tb.flip_busy <= 1'b1;
    repeat (2) @(posedge env.tb.clk);
    expect_read(REG_STATUS, 32'h8, "host flip STATUS");
    expect_read(REG_FLIP_STATUS, 32'h2, "host flip FLIP_STATUS");
  endtask
  function logic [31:0] inject_value(int unsigned bank, int unsigned word);
    return 32'h1 | (32'(INJ_DATA) << 1) | (32'(5) << 4) | (32'(bank) << 20) | (32'(word) << 24);
  endfunction

  // one array write at a bank, and the cycle in which the registers see it
  task inject_write(int unsigned bank, int unsigned delay, output longint unsigned seen);
    repeat (delay) @(posedge env.tb.clk);
    env.tb.inj_write[bank] <= 1'b1;
    @(negedge env.tb.clk);
    seen = sea_tb_report::cycle;
    @(posedge env.tb.clk);
    env.tb.inj_write[bank] <= 1'b0;
  endtask

  // cycle of the access phase of the next ERR_INJECT write
  task inject_access(output longint unsigned seen);
    forever begin
      @(negedge env.tb.clk);
      if (env.apb.vif.psel && env.apb.vif.penable && env.apb.vif.pready && env.apb.vif.pwrite
          && env.apb.vif.paddr == REG_ERR_INJECT) begin
        seen = sea_tb_report::cycle;
        return;
      end
    end
  endtask

  task expect_injections(int unsigned bank, int unsigned count, int unsigned word, string what);
    repeat (2) @(posedge env.tb.clk);
    void'(sea_tb_report::check(
        env.tb.inj_count[bank] == 8'(count) && (count == 0 || env.tb.inj_word[bank] == 4'(word)),
        "regs", $sformatf(
        "%s: bank %0d applied %0d injections, last at word %0d, expected %0d at word %0d",
        what, bank, env.tb.inj_count[bank], env.tb.inj_word[bank], count, word)));
  endtask

  // ERR_INJECT rewritten with ARM around the cycle in which the armed bank applies the first
  // arming: the first is applied once if the bank wrote before the rewrite, and the second
  // stays armed until a write at its own bank applies it once
  task inject_rewrite();
    int unsigned first_word = 3;
    int unsigned second_word = 9;
    for (int other = 0; other < ((env.banks > 1) ? 2 : 1); other++) begin
      for (int unsigned delay = 0; delay < 8; delay++) begin
        int unsigned first_bank = $urandom_range(env.banks - 1);
        int unsigned second_bank = other ? (first_bank + 1) % env.banks : first_bank;
        longint unsigned access_cycle;
        longint unsigned write_cycle;
        int unsigned first_applied;
        int unsigned second_applied;
        string what = $sformatf("%s bank, array write %0d cycles after the rewrite starts",
                                other ? "other" : "same", delay);
        env.reset();
        env.apb.write_ok(REG_ERR_INJECT, inject_value(first_bank, first_word));
        repeat (2) @(posedge env.tb.clk);
        fork
          env.apb.write_ok(REG_ERR_INJECT, inject_value(second_bank, second_word));
          inject_access(access_cycle);
          inject_write(first_bank, delay, write_cycle);
        join
        repeat (2) @(posedge env.tb.clk);

        // the arming that stood when the bank wrote
        first_applied  = (write_cycle <= access_cycle) ? 1 : 0;
        second_applied = (!other && write_cycle > access_cycle + 1) ? 1 : 0;
        if (!other && write_cycle == access_cycle + 1) begin
          second_applied = env.tb.inj_count[first_bank];
        end
        expect_injections(first_bank, first_applied + second_applied,
                          second_applied ? second_word : first_word,
                          {what, ", first arming"});
        if (other) expect_injections(second_bank, 0, 0, {what, ", second bank early"});
        expect_read(REG_ERR_INJECT, inject_value(second_bank, second_word)
                    & ~32'(second_applied), {what, ", ARM after the first"});

        // the second arming at its own bank, then nothing more
        for (int pass = 0; pass < 2; pass++) begin
          longint unsigned unused;
          inject_write(second_bank, 1, unused);
          expect_injections(second_bank, (other ? 0 : first_applied) + 1, second_word,
                            $sformatf("%s, write %0d at the second bank", what, pass));
        end
        expect_read(REG_ERR_INJECT, inject_value(second_bank, second_word) & ~32'h1,
                    {what, ", ARM after the second"});
      end
    end
  endtask
endclass
