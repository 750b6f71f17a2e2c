// transactions with a fixed id, for the order checks
class sea_h2_items;
  static function sea_axi_item write_item(logic [AXI_ADDR_W-1:0] addr, int unsigned beats,
                                          int unsigned size, logic [AXI_ID_W-1:0] id,
                                          bit random_strobes);
    sea_axi_item item;
    item = new();
    item.kind = AXI_WRITE;
    item.addr = addr;
    item.len = 8'(beats - 1);
    item.size = 3'(size);
    item.id = id;
    item.id_fixed = 1'b1;
    for (int unsigned k = 0; k < beats; k++) begin
      logic [AXI_DATA_W-1:0] data;
      for (int unsigned w = 0; w < AXI_DATA_W / 32; w++) begin
        data[w*32+:32] = $urandom;
      end
      item.wdata.push_back(data);
      item.wstrb.push_back(random_strobes ? item.beat_lanes(k
                           ) & AXI_STRB_W'({$urandom, $urandom}) : item.beat_lanes(k));
    end
    return item;
  endfunction

  static function sea_axi_item read_item(logic [LINE_ADDR_W-1:0] line, logic [AXI_ID_W-1:0] id);
    sea_axi_item item;
    item = new();
    item.kind = AXI_READ;
    item.addr = {line, 6'd0};
    item.len = 8'd1;
    item.id = id;
    item.id_fixed = 1'b1;
    return item;
  endfunction
endclass

// shared steps of the tests below
virtual class sea_test_h2_base extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  // a line image with a write item laid over it, per the axi byte lanes
  function logic [LINE_W-1:0] apply_write(logic [LINE_W-1:0] image, sea_axi_item item,
                                          logic [LINE_ADDR_W-1:0] line);
    for (int unsigned k = 0; k < item.beats(); k++) begin
      logic [AXI_ADDR_W-1:0] base;
      logic [AXI_STRB_W-1:0] lanes;
      base  = item.beat_addr(k) & ~AXI_ADDR_W'(BEAT_BYTES - 1);
      lanes = item.beat_lanes(k) & item.wstrb[k];
      if (base[AXI_ADDR_W-1:LINE_OFF_W] != line) begin
        continue;
      end
      for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
        if (lanes[i]) begin
          image[(int'(base%LINE_BYTES)+i)*8+:8] = item.wdata[k][i*8+:8];
        end
      end
    end
    return image;
  endfunction

  function sea_axi_item write_item(logic [AXI_ADDR_W-1:0] addr, int unsigned beats,
                                   int unsigned size, logic [AXI_ID_W-1:0] id, bit random_strobes);
    return sea_h2_items::write_item(addr, beats, size, id, random_strobes);
  endfunction

  function sea_axi_item read_item(logic [LINE_ADDR_W-1:0] line, logic [AXI_ID_W-1:0] id);
    return sea_h2_items::read_item(line, id);
  endfunction

  function logic [LINE_W-1:0] read_data(sea_axi_item item);
    return {item.rdata[1], item.rdata[0]};
  endfunction

  // the cache set of a line, as the interface specification places it
  function int unsigned set_of(logic [LINE_ADDR_W-1:0] line);
    return int'((line / sea_tb_cfg::banks) % sea_tb_cfg::sets());
  endfunction

  task wait_issued(sea_axi_item item, int unsigned timeout_cycles = 2000);
    repeat (timeout_cycles) begin
      if (item.issue_cycle >= 0 || item.done || item.aborted) begin
        return;
      end
      @(posedge env.ctrl.clk);
    end
    sea_tb_report::error("test", $sformatf("never accepted: %s", item.describe()));
  endtask

  // loads of other lines of the set until the line has left the cache
  task evict(logic [LINE_ADDR_W-1:0] line, int unsigned first);
    sea_axi_item items[$];
    int unsigned bank;
    int unsigned set;
    bank = env.bank_of(line);
    set  = set_of(line);
    for (int unsigned i = 0; i < 2 * sea_tb_cfg::ways; i++) begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] other;
      other = env.conflict_line(first + i, bank, set);
      env.model.init_line(other);
      touch(other);
      item = env.load_item({other, 6'd0}, 2);
      env.masters[port_of(i)].post(item);
      items.push_back(item);
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end
  endtask

  // link requests of one line since a cycle, in order
  function void line_requests(logic [LINE_ADDR_W-1:0] line, longint since, ref int found[$]);
    found.delete();
    foreach (env.watch.requests[r]) begin
      if (env.watch.requests[r].line == line && env.watch.requests[r].cycle >= since) begin
        found.push_back(r);
      end
    end
  endfunction

  task read_register(logic [APB_ADDR_W-1:0] addr, output logic [31:0] value);
    env.apb.read_ok(addr, value);
  endtask
endclass

// the random suite at its heaviest: every port, bursts, partial stores, atomics, snoops raced
// against grants, starved credits on every channel, random host latency and single-bit errors
class sea_test_rnd_stress extends sea_test_h2_base;
  int unsigned operations = 1500;
  sea_traffic traffic;
  bit running;
  int unsigned injections;
  int unsigned injected;

  function new(sea_tb_env env);
    super.new(env);
    budget = 900000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    home.fixed_latency = 1'b0;
    home.delay_min = '{1, 1, 1, 1};
    home.delay_max = '{300, 80, 300, 40};
    home.retry_percent = 10;
    home.grant_e_percent = 50;
    home.own_grant_e_percent = 25;
    home.snoop_race_percent = 30;
    home.starve_percent = '{8, 8, 8, 8};
    home.starve_max_cycles = 80;
    home.beat_shuffle_percent = 30;
    home.writeback_delay = 1 + $urandom % 40;
    home.credit_delay = '{$urandom % 4, $urandom % 4, $urandom % 4, 0};
    env.host.peer.issue_percent = 20;
    env.host.peer.evict_percent = 4;
    env.host.peer.max_outstanding = 6;
    foreach (env.masters[p]) begin
      env.masters[p].rready_pct = 50 + $urandom % 40;
      env.masters[p].bready_pct = 50 + $urandom % 40;
      env.masters[p].ar_gap_pct = 10;
      env.masters[p].aw_gap_pct = 10;
      env.masters[p].w_gap_pct = 10;
      env.masters[p].early_w = p % 2 == 1;
      env.masters[p].id_count = 16;
    end
  endfunction

  // one single-bit error at a time into a random tag or data word, armed again once applied
  task injector();
    logic [31:0] value;
    while (running) begin
      env.wait_cycles(150 + $urandom % 400);
      if (!running) begin
        break;
      end
      env.apb.read_ok(REG_ERR_INJECT, value);
      if (value[0]) begin
        continue;
      end
      injected += injections != 0;
      injections++;
      if ($urandom % 2) begin
        inject(1'b1, 1'b0, 1'b0, $urandom % DATA_CODE_W, 0, $urandom % sea_tb_cfg::banks,
               $urandom % WORDS_PER_LINE);
      end else begin
        inject(1'b0, 1'b0, 1'b0, $urandom % 16, 0, $urandom % sea_tb_cfg::banks, 0);
      end
    end
  endtask

  virtual function void build_pool();
    traffic = new(env);
    traffic.load_pct = 35;
    traffic.store_pct = 20;
    traffic.partial_pct = 20;
    traffic.atomic_pct = 15;
    traffic.narrow_pct = 30;
    for (int unsigned i = 0; i < 8; i++) begin
      traffic.lines.push_back(env.contiguous_line(i));
      traffic.burst_lines.push_back(env.contiguous_line(i));
    end
    for (int unsigned b = 0; b < sea_tb_cfg::banks && b < 2; b++) begin
      for (int unsigned i = 0; i < sea_tb_cfg::ways + 3; i++) begin
        traffic.lines.push_back(env.conflict_line(i, b, 3));
      end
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
    logic [31:0] ce;
    logic [31:0] ue;
    logic [31:0] status;
    logic [31:0] value;
    build_pool();
    share_pool();
    clear_error_log();
    error_counts(ce, ue);

    running = 1'b1;
    fork
      injector();
    join_none
    traffic.run(operations * 4 / (env.ports > 4 ? env.ports : 4));
    running = 1'b0;
    env.final_readback(touched);

    // every single-bit error corrected: nothing uncorrectable, no data lost (scoreboard)
    env.apb.read_ok(REG_ERR_INJECT, value);
    injected += !value[0] && injections != 0;
    error_counts(ce, ue);
    env.apb.read_ok(REG_ERR_STATUS, status);
    void'(sea_tb_report::check(
        ue == 0 && !status[2],
        "test",
        $sformatf(
            "%0d uncorrectable events after %0d single-bit injections (ERR_STATUS 0x%0h)",
            ue,
            injected,
            status)
    ));
    void'(sea_tb_report::check(
        env.model.loads_checked > operations / 4 && env.model.atomics_checked > 0 &&
            env.host.home.snoops_grant_pending > 0 && env.host.home.race_snoops > 0 &&
            env.host.home.retries > 0 && injected > 0,
        "test",
        $sformatf(
            "thin run: %0d loads, %0d atomics, %0d grant-pending snoops, %0d raced, %0d retries, %0d injections",
            env.model.loads_checked,
            env.model.atomics_checked,
            env.host.home.snoops_grant_pending,
            env.host.home.race_snoops,
            env.host.home.retries,
            injected)
    ));
    figure("rnd_stress_injected", real'(injected), "single-bit errors");
    figure("rnd_stress_corrected_events", real'(ce), "events");
    figure("rnd_stress_snoop_latency_max", real'(env.host.snoop_latency.latency_max), "cycles");
  endtask
endclass

// writes of one port to one line merge unless a read or atomic of the line comes between them
class sea_test_dir_write_merge extends sea_test_h2_base;
  int unsigned rounds = 4;

  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 160;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
      env.masters[p].w_gap_pct  = 0;
      env.masters[p].id_count   = 16;
    end
  endfunction

  // writes that may merge: whole line, partial beat, narrow bytes and a burst of dwords
  task mergeable(int unsigned index);
    sea_axi_item writes[$];
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_W-1:0] expected;
    int unsigned port;
    int found[$];
    int unsigned evicts;
    longint since;
    port = port_of(index);
    line = fresh_line(4000 + index, index % sea_tb_cfg::banks);
    env.model.init_line(line);
    touch(line);
    expected = env.host.home.read_memory(line);
    since = longint'(sea_tb_report::cycle);

    writes.push_back(write_item({line, 6'd0}, 2, 5, 1, 1'b0));
    writes.push_back(write_item({line, 6'd32}, 1, 5, 2, 1'b1));
    for (int unsigned b = 0; b < 3; b++) begin
      writes.push_back(write_item({line, 6'(7 + b * 19)}, 1, 0, AXI_ID_W'(3 + b), 1'b0));
    end
    writes.push_back(write_item({line, 6'd16}, 4, 3, 1, 1'b1));
    writes.push_back(write_item({line, 6'd40}, 1, 2, 2, 1'b0));
    foreach (writes[i]) begin
      env.masters[port].post(writes[i]);
      expected = apply_write(expected, writes[i], line);
    end
    foreach (writes[i]) begin
      writes[i].wait_done();
      void'(sea_tb_report::check(
          writes[i].bresp == 2'(RESP_OKAY),
          "test",
          $sformatf(
              "merge round %0d: bresp %0d for %s", index, writes[i].bresp, writes[i].describe())
      ));
    end

    // per-id b order among the merged writes
    void'(sea_tb_report::check(
        writes[0].complete_cycle <= writes[5].complete_cycle &&
            writes[1].complete_cycle <= writes[6].complete_cycle,
        "test",
        $sformatf(
            "merge round %0d: b of one id out of order", index)
    ));

    // one request for the line, then the merged image at axi
    line_requests(line, since, found);
    void'(sea_tb_report::check(
        found.size() == 1 && env.watch.requests[found[0]].op == DREQ_RD_OWN,
        "test",
        $sformatf(
            "merge round %0d: %0d link requests for line 0x%0h, expected one RdOwn",
            index,
            found.size(),
            line)
    ));
    item = env.load_item({line, 6'd0}, 2);
    env.run_item(port_of(index + 1), item);
    void'(sea_tb_report::check(
        read_data(
            item
        ) == expected,
        "test",
        $sformatf(
            "merge round %0d: line 0x%0h reads 0x%0h, expected 0x%0h",
            index,
            line,
            read_data(
                item
            ),
            expected)
    ));

    // one DirtyEvict carries the merged image to the home
    since = longint'(sea_tb_report::cycle);
    evict(line, 100 + index * 64);
    env.wait_cycles(400);
    evicts = 0;
    line_requests(line, since, found);
    foreach (found[i]) begin
      if (env.watch.requests[found[i]].op == DREQ_DIRTY_EVICT) begin
        evicts++;
      end
    end
    void'(sea_tb_report::check(
        evicts == 1 && env.host.home.read_memory(
            line
        ) == expected,
        "test",
        $sformatf(
            "merge round %0d: %0d DirtyEvict of line 0x%0h, home memory 0x%0h, expected 0x%0h",
            index,
            evicts,
            line,
            env.host.home.read_memory(
                line
            ),
            expected)
    ));
  endtask

  // a read or an atomic accepted between two writes of a line keeps them apart
  task separated(int unsigned index, bit atomic);
    sea_axi_item first;
    sea_axi_item between;
    sea_axi_item second;
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_W-1:0] initial_image;
    logic [LINE_W-1:0] expected;
    logic [63:0] old_value;
    int unsigned port;
    port = port_of(index);
    line = fresh_line(4100 + index * 2 + atomic, (index + 1) % sea_tb_cfg::banks);
    env.model.init_line(line);
    touch(line);
    initial_image = env.host.home.read_memory(line);

    // the line misses, so all three wait at the port or the bank together
    first = write_item({line, 6'd0}, 2, 5, 1, atomic ? 1'b0 : 1'b1);
    if (atomic) begin
      between = env.atomic_item(WOP_FETCH_ADD, {line, 6'd8}, 1'b1, 64'h1_0000_0001);
    end else begin
      between = read_item(line, 2);
    end
    second = write_item({line, 6'd0}, 2, 5, 3, 1'b0);
    env.masters[port].post(first);
    wait_issued(first);
    env.masters[port].post(between);
    wait_issued(between);
    env.masters[port].post(second);
    first.wait_done();
    between.wait_done();
    second.wait_done();
    expected = apply_write(initial_image, first, line);
    if (atomic) begin
      old_value = env.atomic_old(between);
      void'(sea_tb_report::check(
          between.bresp == 2'(RESP_OKAY) && old_value == expected[64+:64],
          "test",
          $sformatf(
              "separated round %0d: fetch-add between two writes read 0x%0h, expected 0x%0h",
              index,
              old_value,
              expected[64+:64])
      ));
    end else begin
      void'(sea_tb_report::check(
          read_data(
              between
          ) == expected,
          "test",
          $sformatf(
              "separated round %0d: read between two writes of line 0x%0h saw 0x%0h, expected 0x%0h",
              index,
              line,
              read_data(
                  between
              ),
              expected)
      ));
    end
    item = env.load_item({line, 6'd0}, 2);
    env.run_item(port, item);
    void'(sea_tb_report::check(
        read_data(
            item
        ) == apply_write(
            expected, second, line
        ),
        "test",
        $sformatf(
            "separated round %0d: line 0x%0h does not end with the second write", index, line)
    ));
  endtask

  virtual task body();
    for (int unsigned i = 0; i < rounds; i++) begin
      mergeable(i);
      separated(i, 1'b0);
      separated(i, 1'b1);
    end
    env.final_readback(touched);
  endtask
endclass

// the error log through every error kind the H build produces
class sea_test_dir_error_log extends sea_test_h2_base;
  logic [31:0] ce_count;
  logic [31:0] ue_count;

  function new(sea_tb_env env);
    super.new(env);
    budget = 300000;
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

  task expect_status(bit valid, bit overflow, bit uncorrectable, string what);
    logic [31:0] status;
    env.apb.read_ok(REG_ERR_STATUS, status);
    void'(sea_tb_report::check(
        status[2:0] == {uncorrectable, overflow, valid},
        "test",
        $sformatf(
            "%s: ERR_STATUS 0x%0h, expected VALID %0d OVERFLOW %0d UE %0d",
            what,
            status,
            valid,
            overflow,
            uncorrectable)
    ));
  endtask

  task expect_counts(int unsigned ce_added, int unsigned ue_added, string what);
    logic [31:0] ce;
    logic [31:0] ue;
    error_counts(ce, ue);
    void'(sea_tb_report::check(
        ce == ce_count + ce_added && ue == ue_count + ue_added,
        "test",
        $sformatf(
            "%s: counts CE %0d UE %0d, expected CE %0d UE %0d",
            what,
            ce,
            ue,
            ce_count + ce_added,
            ue_count + ue_added)
    ));
    ce_count = ce;
    ue_count = ue;
  endtask

  task expect_type(err_type_e kind, string what);
    logic [31:0] value;
    env.apb.read_ok(REG_ERR_TYPE, value);
    void'(sea_tb_report::check(
        value[3:0] == kind,
        "test",
        $sformatf(
            "%s: ERR_TYPE %0d, expected %0d (%s)", what, value[3:0], kind, kind.name())
    ));
  endtask

  task expect_location(logic [LINE_ADDR_W-1:0] line, string what);
    logic [31:0] location;
    env.apb.read_ok(REG_ERR_LOC, location);
    void'(sea_tb_report::check(
        location[31:16] == 16'(set_of(
            line
        )),
        "test",
        $sformatf(
            "%s: ERR_LOC set %0d, expected %0d", what, location[31:16], set_of(line))
    ));
  endtask

  task expect_irq(bit pending, string what);
    logic [31:0] irq_status;
    env.apb.read_ok(REG_IRQ_STATUS, irq_status);
    env.wait_cycles(2);
    void'(sea_tb_report::check(
        irq_status[1] == pending && env.apb.vif.irq === pending,
        "test",
        $sformatf(
            "%s: IRQ_STATUS 0x%0h and irq %b, expected UE %0d",
            what,
            irq_status,
            env.apb.vif.irq,
            pending)
    ));
  endtask

  task clear_all();
    clear_error_log();
    env.wait_cycles(2);
    expect_status(1'b0, 1'b0, 1'b0, "after W1C");
  endtask

  task stray_response(h2d_rsp_op_e op, link_tag_t tag);
    home_rsp_item_t item;
    item.ready = env.host.home.cycle;
    item.message.op = op;
    item.message.with_data = 1'b0;
    item.message.tag = tag;
    item.line = '0;
    item.closes_request = 1'b0;
    env.host.protocol.stray_responses_expected++;
    env.host.home.rsp_queue.push_back(item);
    env.wait_cycles(60);
  endtask

  virtual task body();
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_ADDR_W-1:0] first_line;
    logic [31:0] address_low;
    logic [31:0] address_high;
    link_tag_t tag;
    int unsigned banks;
    bit slverr;
    banks = sea_tb_cfg::banks;
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h2);
    clear_all();
    error_counts(ce_count, ue_count);

    // a correctable tag error fills the record
    first_line = fresh_line(5000, 0);
    env.model.init_line(first_line);
    load_line(0, first_line, item);
    inject(1'b0, 1'b0, 1'b0, 2, 0, 0, 0);
    store_line(0, first_line, random_line(), item);
    expect_applied("tag CE");
    load_line(0, first_line, item);
    expect_status(1'b1, 1'b0, 1'b0, "tag CE");
    expect_type(ERR_TAG_CE, "tag CE");
    expect_error_record(ERR_TAG_CE, first_line, "tag CE");
    expect_location(first_line, "tag CE");
    expect_counts(1, 0, "tag CE");
    expect_irq(1'b0, "tag CE");

    // a second, correctable data error only sets OVERFLOW; writing 0 clears nothing
    line = fresh_line(5001, 1 % banks);
    env.model.init_line(line);
    load_line(0, line, item);
    inject(1'b1, 1'b0, 1'b0, 5, 0, 1 % banks, 3);
    store_line(0, line, random_line(), item);
    expect_applied("data CE after tag CE");
    load_line(0, line, item);
    env.apb.write_ok(REG_ERR_STATUS, 32'h0);
    expect_status(1'b1, 1'b1, 1'b0, "data CE after tag CE");
    expect_type(ERR_TAG_CE, "data CE after tag CE");
    expect_error_record(ERR_TAG_CE, first_line, "data CE after tag CE");
    expect_counts(1, 0, "data CE after tag CE");

    // an uncorrectable data error on a clean line, third: the record stays, the interrupt rises
    line = fresh_line(5002, 0);
    env.model.init_line(line);
    inject(1'b1, 1'b1, 1'b0, 1, 9, 0, 2);
    load_line(0, line, item);
    expect_applied("data UE on a clean line after two CE");
    load_line(0, line, item);
    expect_status(1'b1, 1'b1, 1'b0, "data UE on a clean line after two CE");
    expect_type(ERR_TAG_CE, "data UE on a clean line after two CE");
    expect_counts(0, 1, "data UE on a clean line after two CE");
    expect_irq(1'b1, "data UE on a clean line after two CE");

    // the interrupt is W1C and gated by its enable
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
    env.wait_cycles(3);
    void'(sea_tb_report::check(
        env.apb.vif.irq === 1'b0, "test", "irq stays high with IRQ_ENABLE.UE clear"
    ));
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h2);
    env.apb.write_ok(REG_IRQ_STATUS, 32'h2);
    expect_irq(1'b0, "after IRQ_STATUS W1C");

    // W1C of VALID clears the whole record
    clear_all();
    expect_type(ERR_NONE, "after W1C");
    env.apb.read_ok(REG_ERR_ADDR_LO, address_low);
    env.apb.read_ok(REG_ERR_ADDR_HI, address_high);
    void'(sea_tb_report::check(
        address_low == 0 && address_high == 0,
        "test",
        $sformatf(
            "ERR_ADDR 0x%0h_%08h after W1C of VALID", address_high, address_low)
    ));

    // both tag copies uncorrectable: first event, uncorrectable
    line = fresh_line(5003, 1 % banks);
    env.model.init_line(line);
    inject(1'b0, 1'b1, 1'b1, 1, 4, 1 % banks, 0);
    load_line(0, line, item);
    expect_applied("tag UE");
    load_line(0, line, item);
    expect_status(1'b1, 1'b0, 1'b1, "tag UE");
    expect_type(ERR_TAG_UE, "tag UE");
    expect_error_record(ERR_TAG_UE, line, "tag UE");
    expect_counts(0, 1, "tag UE");
    expect_irq(1'b1, "tag UE");
    env.apb.write_ok(REG_IRQ_STATUS, 32'h2);
    clear_all();

    // uncorrectable data on a dirty line, then the poison it leaves
    line = fresh_line(5004, 0);
    env.model.init_line(line);
    store_line(0, line, random_line(), item);
    inject(1'b1, 1'b1, 1'b0, 3, 17, 0, 5);
    store_line(0, line, random_line(), item);
    expect_applied("data UE on a dirty line");
    item = env.load_item({line, 6'd0}, 2);
    item.allowed_resp.push_back(2'(RESP_SLVERR));
    env.run_item(0, item);
    expect_status(1'b1, 1'b0, 1'b1, "data UE on a dirty line");
    expect_error_record(ERR_DATA_UE, line, "data UE on a dirty line");
    expect_location(line, "data UE on a dirty line");
    expect_counts(0, 1, "data UE on a dirty line");
    env.wait_cycles(200);
    clear_all();
    item = env.load_item({line, 6'd0}, 2);
    item.allowed_resp.push_back(2'(RESP_SLVERR));
    env.run_item(0, item);
    expect_status(1'b1, 1'b0, 1'b1, "poison consumed");
    expect_error_record(ERR_POISON, line, "poison consumed");
    expect_counts(0, 1, "poison consumed");
    env.apb.write_ok(REG_IRQ_STATUS, 32'h2);
    clear_all();

    // an access outside the map is answered DECERR and logs nothing
    item = env.load_item(48'h0000_0000_0040, 1);
    env.run_item(0, item);
    expect_status(1'b0, 1'b0, 1'b0, "DECERR access");
    expect_counts(0, 0, "DECERR access");

    // any write clears a count
    env.apb.write(REG_ERR_CE_COUNT, 32'h1234, slverr);
    void'(sea_tb_report::check(!slverr, "test", "PSLVERR on a write to ERR_CE_COUNT"));
    env.apb.write(REG_ERR_UE_COUNT, 32'h0, slverr);
    void'(sea_tb_report::check(!slverr, "test", "PSLVERR on a write to ERR_UE_COUNT"));
    ce_count = 0;
    ue_count = 0;
    expect_counts(0, 0, "after the count writes");

    // responses that match no request: a WbAck for an idle victim entry, then a grant for an
    // idle mshr
    env.wait_cycles(200);
    tag = make_tag(1'b1, 0, VICTIMS_PER_BANK - 1, 0);
    stray_response(HRSP_WB_ACK, tag);
    expect_status(1'b1, 1'b0, 1'b1, "stray WbAck");
    expect_type(ERR_PROTOCOL, "stray WbAck");
    expect_counts(0, 1, "stray WbAck");
    expect_irq(1'b1, "stray WbAck");

    // the link survives the stray WbAck
    line = fresh_line(5005, 0);
    env.model.init_line(line);
    load_line(0, line, item);
    env.host.home.snoop_race_percent = 0;
    env.wait_cycles(200);
    foreach (env.host.home.h2d_credits[channel]) begin
      if (channel == H2D_REQ) begin
        continue;
      end
      void'(sea_tb_report::check(
          env.host.home.h2d_credits[channel] == H2D_INITIAL_CREDITS[channel],
          "test",
          $sformatf(
              "h2d channel %0d has %0d of %0d credits back after the stray WbAck",
              channel,
              env.host.home.h2d_credits[channel],
              H2D_INITIAL_CREDITS[channel])
      ));
    end

    // a stray grant last, in case it stops the device
    tag = make_tag(1'b0, 0, sea_tb_cfg::mshrs / banks - 1, 3);
    stray_response(HRSP_GRANT_S, tag);
    expect_status(1'b1, 1'b1, 1'b1, "stray GrantS after a stray WbAck");
    expect_type(ERR_PROTOCOL, "stray GrantS after a stray WbAck");
    expect_counts(0, 1, "stray GrantS after a stray WbAck");
    env.apb.write_ok(REG_IRQ_STATUS, 32'h2);
    clear_all();

    env.final_readback(touched);
  endtask
endclass

// the home refuses RdShared, RdOwn and Upgrade with Retry; each goes again with its tag
class sea_test_dir_retry extends sea_test_h2_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 60;
  endfunction

  task refuse(string what, d2h_req_op_e op, logic [LINE_ADDR_W-1:0] line, sea_axi_item item,
              int unsigned times);
    int unsigned retries_before;
    int found[$];
    int requests[$];
    logic [31:0] counted_before;
    logic [31:0] counted;
    longint since;
    env.apb.read_ok(REG_CNT_RETRY, counted_before);
    retries_before = env.host.home.retries;
    since = longint'(sea_tb_report::cycle);
    env.host.home.retry_percent = 100;
    env.masters[0].post(item);
    repeat (5000) begin
      if (env.host.home.retries >= retries_before + times) begin
        break;
      end
      @(posedge env.ctrl.clk);
    end
    env.host.home.retry_percent = 0;
    item.wait_done();
    env.wait_cycles(20);
    void'(sea_tb_report::check(
        item.bresp == 2'(RESP_OKAY) || item.kind == AXI_READ,
        "test",
        $sformatf(
            "%s: bresp %0d", what, item.bresp)
    ));

    // the same request and tag, again after each Retry, then granted
    line_requests(line, since, found);
    foreach (found[i]) begin
      if (env.watch.requests[found[i]].op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE}) begin
        requests.push_back(found[i]);
      end
    end
    if (!sea_tb_report::check(
            requests.size() == times + 1,
            "test",
            $sformatf(
                "%s: %0d requests for line 0x%0h after %0d Retry",
                what,
                requests.size(),
                line,
                times)
        )) begin
      return;
    end
    foreach (requests[i]) begin
      watch_request_t request;
      request = env.watch.requests[requests[i]];
      void'(sea_tb_report::check(
          request.op == op && request.tag == env.watch.requests[requests[0]].tag,
          "test",
          $sformatf(
              "%s: request %0d is %s tag %s, expected %s tag %s",
              what,
              i,
              d2h_req_name(
                  request.op
              ),
              tag_name(
                  request.tag
              ),
              d2h_req_name(
                  op
              ),
              tag_name(
                  env.watch.requests[requests[0]].tag
              ))
      ));
      if (i < times) begin
        void'(sea_tb_report::check(
            request.answer == HRSP_RETRY && request.answered >= 0 &&
                env.watch.requests[requests[i+1]].cycle > request.answered,
            "test",
            $sformatf(
                "%s: request %0d answered %0d at %0d, next sent at %0d",
                what,
                i,
                request.answer,
                request.answered,
                env.watch.requests[requests[i+1]].cycle)
        ));
      end else begin
        void'(sea_tb_report::check(
            request.answer inside {HRSP_GRANT_S, HRSP_GRANT_E, HRSP_GRANT_M},
            "test",
            $sformatf(
                "%s: last request answered %0d", what, request.answer)
        ));
      end
    end
    env.wait_cycles(4);
    env.apb.read_ok(REG_CNT_RETRY, counted);
    void'(sea_tb_report::check(
        counted == counted_before + times,
        "test",
        $sformatf(
            "%s: CNT_RETRY went from %0d to %0d after %0d Retry",
            what,
            counted_before,
            counted,
            times)
    ));
  endtask

  virtual task body();
    for (int unsigned round = 0; round < 4; round++) begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      int unsigned times;
      times = round % 2 == 0 ? 1 : 3;

      line  = fresh_line(6000 + round * 4, round % sea_tb_cfg::banks);
      env.model.init_line(line);
      touch(line);
      refuse($sformatf("RdShared round %0d", round), DREQ_RD_SHARED, line, env.load_item(
             {line, 6'd0}, 2), times);

      line = fresh_line(6001 + round * 4, round % sea_tb_cfg::banks);
      env.model.init_line(line);
      touch(line);
      refuse($sformatf("RdOwn round %0d", round), DREQ_RD_OWN, line, env.store_item(
             {line, 6'd32}, random_beat(), $urandom), times);

      // a line held S, then a store or an atomic to it
      line = fresh_line(6002 + round * 4, round % sea_tb_cfg::banks);
      env.model.init_line(line);
      touch(line);
      env.host.home.grant_e_percent = 0;
      load_line(0, line, item);
      env.host.home.grant_e_percent = 50;
      if (round % 2 == 0) begin
        item = env.store_item({line, 6'd0}, random_beat(), $urandom);
      end else begin
        item = env.atomic_item(WOP_FETCH_ADD, {line, 6'd24}, 1'b1, 64'd7);
      end
      refuse($sformatf("Upgrade round %0d", round), DREQ_UPGRADE, line, item, times);
    end
    env.final_readback(touched);
  endtask
endclass

// an Upgrade whose S copy a SnpInv takes meanwhile is granted M with data, and the access is
// performed on the granted data
class sea_test_dir_upgrade_invalidated extends sea_test_h2_base;
  int unsigned rounds = 6;

  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.partial_store_percent = 50;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 60;
    env.host.home.grant_e_percent = 0;
  endfunction

  task round(int unsigned index);
    sea_axi_item item;
    sea_axi_item check;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_W-1:0] granted;
    logic [LINE_W-1:0] expected;
    int unsigned lost_before;
    int found[$];
    int upgrade;
    longint since;
    line = fresh_line(7000 + index, index % sea_tb_cfg::banks);
    env.model.init_line(line);
    touch(line);
    load_line(port_of(index), line, item);

    // the snoop waits on its channel until the Upgrade is on the link
    lost_before = env.host.home.lost_copy_upgrades;
    env.host.home.snoop_hold = 1'b1;
    since = longint'(sea_tb_report::cycle);
    env.host.peer.start(line, PEER_STORE);
    if (index % 2 == 0) begin
      item = env.store_item({line, 6'(index % 2 * 32)}, random_beat(), $urandom);
    end else begin
      item = env.atomic_item(WOP_FETCH_ADD, {line, 6'(8 * (index % 8))}, 1'b1, 64'd3);
    end
    env.masters[port_of(index)].post(item);
    upgrade = -1;
    repeat (1000) begin
      line_requests(line, since, found);
      foreach (found[i]) begin
        if (env.watch.requests[found[i]].op == DREQ_UPGRADE) begin
          upgrade = found[i];
        end
      end
      if (upgrade >= 0) begin
        break;
      end
      @(posedge env.ctrl.clk);
    end
    env.wait_cycles(6);
    env.host.home.snoop_hold = 1'b0;
    item.wait_done();
    env.wait_cycles(20);
    if (!sea_tb_report::check(
            upgrade >= 0, "test", $sformatf("round %0d: no Upgrade for line 0x%0h", index, line)
        )) begin
      return;
    end

    // granted M with data, which the peer's store is in
    granted = env.host.home.read_memory(line);
    void'(sea_tb_report::check(
        env.watch.requests[upgrade].answer == HRSP_GRANT_M &&
            env.host.home.lost_copy_upgrades == lost_before + 1,
        "test",
        $sformatf(
            "round %0d: Upgrade answered %0d, %0d upgrades granted with data",
            index,
            env.watch.requests[upgrade].answer,
            env.host.home.lost_copy_upgrades - lost_before)
    ));
    void'(sea_tb_report::check(
        item.bresp == 2'(RESP_OKAY), "test", $sformatf("round %0d: bresp %0d", index, item.bresp)
    ));
    if (item.kind == AXI_ATOMIC) begin
      void'(sea_tb_report::check(
          env.atomic_old(
              item
          ) == granted[8*(index%8)*8+:64],
          "test",
          $sformatf(
              "round %0d: fetch-add read 0x%0h, the granted line holds 0x%0h",
              index,
              env.atomic_old(
                  item
              ),
              granted[8*(index%8)*8+:64])
      ));
      expected = granted;
      expected[8*(index%8)*8+:64] = granted[8*(index%8)*8+:64] + 64'd3;
    end else begin
      expected = apply_write(granted, item, line);
    end
    check = env.load_item({line, 6'd0}, 2);
    env.run_item(port_of(index + 1), check);
    void'(sea_tb_report::check(
        read_data(
            check
        ) == expected,
        "test",
        $sformatf(
            "round %0d: line 0x%0h reads 0x%0h, expected the granted data 0x%0h with the access",
            index,
            line,
            read_data(
                check
            ),
            expected)
    ));
  endtask

  virtual task body();
    for (int unsigned i = 0; i < rounds; i++) begin
      round(i);
    end
    env.final_readback(touched);
  endtask
endclass

// bursts of every shape, then one snapshot per line under a concurrent writer, per-id order of
// r and b, and reads of other ids passing a miss
class sea_test_dir_axi_bursts_order extends sea_test_dir_axi_bursts;
  int unsigned snapshots = 40;
  bit writing;

  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
  endfunction

  function bit seen_line(sea_axi_item item, logic [LINE_ADDR_W-1:0] line,
                         output byte unsigned value, output bit mixed);
    bit found;
    found = 1'b0;
    mixed = 1'b0;
    value = 0;
    for (int unsigned k = 0; k < item.rdata.size(); k++) begin
      logic [AXI_ADDR_W-1:0] base;
      logic [AXI_STRB_W-1:0] lanes;
      base  = item.beat_addr(k) & ~AXI_ADDR_W'(BEAT_BYTES - 1);
      lanes = item.beat_lanes(k);
      if (base[AXI_ADDR_W-1:LINE_OFF_W] != line) begin
        continue;
      end
      for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
        if (!lanes[i]) begin
          continue;
        end
        if (!found) begin
          value = item.rdata[k][i*8+:8];
          found = 1'b1;
        end else if (item.rdata[k][i*8+:8] != value) begin
          mixed = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // one port writes two lines whole, every byte of a line with the same version, while another
  // reads them with narrow, wrapping and line-crossing bursts
  task snapshot_per_line();
    sea_axi_item reads[$];
    logic [LINE_ADDR_W-1:0] lines[2];
    int unsigned torn;
    int unsigned checked;
    if (env.ports < 2) begin
      sea_tb_report::info("test",
                          "one snapshot per line needs a second port as the writer: not driven");
      return;
    end
    lines[0] = fresh_line(8000, 0);
    lines[1] = lines[0] + 1;
    foreach (lines[i]) begin
      env.model.init_line(lines[i]);
      touch(lines[i]);
    end
    foreach (lines[i]) begin
      sea_axi_item item;
      store_line(1, lines[i], {LINE_BYTES{8'hff}}, item);
    end
    writing = 1'b1;
    fork
      begin
        for (int unsigned v = 1; writing; v++) begin
          sea_axi_item item;
          item = new();
          item.kind = AXI_WRITE;
          item.addr = {lines[v%2], 6'd0};
          item.len = 8'd1;
          item.wdata.push_back({BEAT_BYTES{8'(v)}});
          item.wdata.push_back({BEAT_BYTES{8'(v)}});
          item.wstrb.push_back('1);
          item.wstrb.push_back('1);
          env.run_item(1, item);
        end
      end
    join_none
    for (int unsigned n = 0; n < snapshots; n++) begin
      sea_axi_item item;
      item = new();
      item.kind = AXI_READ;
      case (n % 4)
        0: begin
          item.addr = {lines[0], 6'd0};
          item.size = 3'd2;
          item.len  = 8'd15;
        end
        1: begin
          item.addr  = {lines[1], 6'd48};
          item.size  = 3'd4;
          item.len   = 8'd3;
          item.burst = 2'(AXI_BURST_WRAP);
        end
        2: begin
          item.addr = {lines[0], 6'd32};
          item.size = 3'd5;
          item.len  = 8'd2;
        end
        default: begin
          item.addr = {lines[0], 6'd8};
          item.size = 3'd3;
          item.len  = 8'd14;
        end
      endcase
      env.masters[0].post(item);
      reads.push_back(item);
    end
    foreach (reads[i]) begin
      reads[i].wait_done();
    end
    writing = 1'b0;
    env.wait_ports_idle();

    torn = 0;
    checked = 0;
    foreach (reads[i]) begin
      foreach (lines[l]) begin
        byte unsigned value;
        bit mixed;
        if (!seen_line(reads[i], lines[l], value, mixed)) begin
          continue;
        end
        checked++;
        if (mixed) begin
          torn++;
          sea_tb_report::error(
              "test", $sformatf(
              "%s saw line 0x%0h torn between writes", reads[i].describe(), lines[l]));
        end
      end
    end
    void'(sea_tb_report::check(
        checked >= snapshots, "test", $sformatf("%0d line snapshots checked", checked)
    ));
    figure("axi_bursts_line_snapshots", real'(checked), "snapshots");
  endtask

  // the grant of a line's first request, seen on the link
  function longint grant_cycle(logic [LINE_ADDR_W-1:0] line, longint since);
    foreach (env.watch.requests[r]) begin
      if (env.watch.requests[r].line == line && env.watch.requests[r].cycle >= since &&
          env.watch.requests[r].answered >= 0 &&
          env.watch.requests[r].answer inside {HRSP_GRANT_S, HRSP_GRANT_E, HRSP_GRANT_M}) begin
        return env.watch.requests[r].answered;
      end
    end
    return -1;
  endfunction

  // one id: a miss, then hits, in order; other ids: hits that may pass the miss
  task id_order(int unsigned round);
    sea_axi_item miss_read;
    sea_axi_item miss_write;
    sea_axi_item same_id[$];
    sea_axi_item other_id[$];
    logic [LINE_ADDR_W-1:0] present[$];
    logic [LINE_ADDR_W-1:0] absent_read;
    logic [LINE_ADDR_W-1:0] absent_write;
    int unsigned port;
    int unsigned passed;
    longint since;
    longint granted;
    port = port_of(round);
    for (int unsigned i = 0; i < 6; i++) begin
      sea_axi_item item;
      present.push_back(fresh_line(8100 + round * 16 + i, i % sea_tb_cfg::banks));
      env.model.init_line(present[i]);
      touch(present[i]);
      load_line(port, present[i], item);
    end
    absent_read  = fresh_line(8110 + round * 16, 0);
    absent_write = fresh_line(8111 + round * 16, 0);
    env.model.init_line(absent_read);
    env.model.init_line(absent_write);
    touch(absent_read);
    touch(absent_write);
    since = longint'(sea_tb_report::cycle);

    miss_read = sea_h2_items::read_item(absent_read, 1);
    env.masters[port].post(miss_read);
    miss_write = sea_h2_items::write_item({absent_write, 6'd0}, 2, 5, 1, 1'b1);
    env.masters[port].post(miss_write);
    for (int unsigned i = 0; i < 3; i++) begin
      sea_axi_item item;
      item = sea_h2_items::read_item(present[i], 1);
      env.masters[port].post(item);
      same_id.push_back(item);
      item = sea_h2_items::write_item({present[i], 6'd32}, 1, 5, 1, 1'b1);
      env.masters[port].post(item);
      same_id.push_back(item);
    end
    for (int unsigned i = 3; i < 6; i++) begin
      sea_axi_item item;
      item = sea_h2_items::read_item(present[i], AXI_ID_W'(2 + i));
      env.masters[port].post(item);
      other_id.push_back(item);
    end
    miss_read.wait_done();
    miss_write.wait_done();
    foreach (same_id[i]) begin
      same_id[i].wait_done();
    end
    foreach (other_id[i]) begin
      other_id[i].wait_done();
    end

    // r and b of one id in request order; a b only after its line was granted
    foreach (same_id[i]) begin
      sea_axi_item first;
      first = same_id[i].kind == AXI_READ ? miss_read : miss_write;
      void'(sea_tb_report::check(
          same_id[i].complete_cycle > first.complete_cycle,
          "test",
          $sformatf(
              "round %0d: %s done at %0d, before the earlier miss of its id at %0d",
              round,
              same_id[i].describe(),
              same_id[i].complete_cycle,
              first.complete_cycle)
      ));
    end
    granted = grant_cycle(absent_write, since);
    void'(sea_tb_report::check(
        granted >= 0 && miss_write.complete_cycle > granted,
        "test",
        $sformatf(
            "round %0d: b of the missing write at %0d, its line granted at %0d",
            round,
            miss_write.complete_cycle,
            granted)
    ));
    passed = 0;
    foreach (other_id[i]) begin
      passed += other_id[i].complete_cycle < miss_read.complete_cycle;
    end
    figure($sformatf("axi_bursts_other_ids_passing_round%0d", round), real'(passed), "reads");
  endtask

  virtual task body();
    snapshot_per_line();
    for (int unsigned round = 0; round < 2; round++) begin
      id_order(round);
    end
    super.body();
  endtask
endclass

// credits withheld on the device's data and snoop answer channels, beyond the home's four-cycle
// rule, with no other traffic that a bound depends on, then the request channel as before
class sea_test_dir_link_credits_all extends sea_test_dir_link_credits;
  int unsigned fewest_h2d[CHANNELS];
  bit sampling;

  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  // the deliberate testbench fault of the verification plan
  virtual function void configure();
    super.configure();
    env.host.home.fault_withhold_data_credit = $test$plusargs("FAULT_WITHHOLD_DATA_CREDIT");
  endfunction

  task sample_h2d();
    while (sampling) begin
      @(posedge env.ctrl.clk);
      foreach (fewest_h2d[channel]) begin
        if (env.host.home.h2d_credits[channel] < fewest_h2d[channel]) begin
          fewest_h2d[channel] = env.host.home.h2d_credits[channel];
        end
      end
    end
  endtask

  task starve(int channel);
    env.host.home.starve_percent[channel] = 100;
    env.host.home.starve_left[channel] = 1000000;
    env.host.home.credit_return_limit = 1000000;
    env.host.protocol.credit_return_limit = 1000000;
  endtask

  // the monitor's four-cycle rule comes back once the withheld credits are home
  task give_back(int channel);
    env.host.home.starve_percent[channel] = 0;
    env.host.home.starve_left[channel] = 0;
    env.host.home.credit_return_limit = 4;
    repeat (2000) begin
      if (env.host.home.d2h_owed[channel].size() == 0) begin
        break;
      end
      @(posedge env.ctrl.clk);
    end
    env.wait_cycles(8);
    env.host.protocol.credit_return_limit = 4;
  endtask

  // dirty evictions wait for data credits: at most the credits' worth of beats leave
  task data_channel();
    sea_axi_item items[$];
    int unsigned banks;
    int unsigned evictions;
    longint unsigned beats_before;
    longint unsigned beats;
    banks = sea_tb_cfg::banks < 4 ? sea_tb_cfg::banks : 4;
    wait_idle();
    beats_before = env.counts.d2h_data_beats;
    starve(D2H_DATA);
    env.wait_cycles(2);
    for (int unsigned b = 0; b < banks; b++) begin
      for (int unsigned i = 0; i < sea_tb_cfg::ways + 6; i++) begin
        sea_axi_item item;
        logic [LINE_ADDR_W-1:0] line;
        line = env.conflict_line(i, b, 50);
        env.model.init_line(line);
        touch(line);
        item = env.store_item({line, 6'd0}, random_beat());
        env.masters[port_of(i+b)].post(item);
        items.push_back(item);
      end
    end
    evictions = 6 * banks;
    env.wait_cycles(1500);
    beats = env.counts.d2h_data_beats - beats_before;
    void'(sea_tb_report::check(
        beats == (2 * evictions < D2H_DATA_CREDITS ? 2 * evictions : D2H_DATA_CREDITS),
        "test",
        $sformatf(
            "%0d data beats sent with %0d data credits and %0d dirty evictions waiting",
            beats,
            D2H_DATA_CREDITS,
            evictions)
    ));
    figure("link_credits_data_beats_starved", real'(beats), "beats");
    give_back(D2H_DATA);
    foreach (items[i]) begin
      items[i].wait_done();
    end
    wait_idle();
    void'(sea_tb_report::check(
        env.counts.d2h_data_beats - beats_before >= 2 * evictions,
        "test",
        $sformatf(
            "%0d data beats for %0d dirty evictions after the data credits came back",
            env.counts.d2h_data_beats - beats_before,
            evictions)
    ));
  endtask

  // snoops to modified lines wait for snoop answer credits: every snoop credit ends up held
  task snoop_answer_channel();
    logic [LINE_ADDR_W-1:0] lines[$];
    int unsigned count;
    int unsigned answers_before;
    int unsigned answers;
    count = D2H_SNPRSP_CREDITS + H2D_SNP_CREDITS + 4;
    for (int unsigned i = 0; i < count; i++) begin
      sea_axi_item item;
      lines.push_back(fresh_line(9000 + i, i % sea_tb_cfg::banks));
      env.model.init_line(lines[i]);
      touch(lines[i]);
      store_line(port_of(i), lines[i], random_line(), item);
    end
    wait_idle();
    starve(D2H_SNPRSP);
    env.host.snoop_latency.bound = 1000000;
    env.wait_cycles(2);
    answers_before = env.watch.snoops.size();
    foreach (lines[i]) begin
      env.host.peer.start(lines[i], PEER_STORE);
    end
    env.wait_cycles(1500);
    answers = 0;
    for (int unsigned s = answers_before; s < env.watch.snoops.size(); s++) begin
      answers += env.watch.snoops[s].answered >= 0;
    end
    void'(sea_tb_report::check(
        answers <= D2H_SNPRSP_CREDITS && env.host.home.h2d_credits[H2D_SNP] == 0,
        "test",
        $sformatf(
            "%0d snoop answers with %0d answer credits, %0d of %0d snoop credits left at the home",
            answers,
            D2H_SNPRSP_CREDITS,
            env.host.home.h2d_credits[H2D_SNP],
            H2D_SNP_CREDITS)
    ));
    figure("link_credits_snoop_answers_starved", real'(answers), "answers");
    give_back(D2H_SNPRSP);
    repeat (5000) begin
      if (env.host.peer.outstanding() == 0) begin
        break;
      end
      @(posedge env.ctrl.clk);
    end
    void'(sea_tb_report::check(
        env.host.peer.outstanding() == 0,
        "test",
        $sformatf(
            "%0d peer stores still wait after the answer credits came back",
            env.host.peer.outstanding())
    ));
    wait_idle();
    env.host.snoop_latency.bound = SNOOP_BOUND_CYCLES;
  endtask

  virtual task body();
    foreach (fewest_h2d[channel]) begin
      fewest_h2d[channel] = H2D_INITIAL_CREDITS[channel];
    end
    sampling = 1'b1;
    fork
      sample_h2d();
    join_none
    data_channel();
    snoop_answer_channel();
    sampling = 1'b0;
    figure("link_credits_fewest_h2d_rsp", real'(fewest_h2d[H2D_RSP]), "credits");
    figure("link_credits_fewest_h2d_snp", real'(fewest_h2d[H2D_SNP]), "credits");
    figure("link_credits_fewest_h2d_data", real'(fewest_h2d[H2D_DATA]), "credits");
    super.body();
  endtask
endclass
