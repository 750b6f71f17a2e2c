// error log checks for protocol error events
class sea_protocol_log;
  localparam logic [31:0] STATUS_VALID = 32'h1;
  localparam logic [31:0] STATUS_OVERFLOW = 32'h2;
  localparam logic [31:0] STATUS_UE = 32'h4;
  localparam logic [31:0] STATUS_LOST = 32'h8;

  sea_tb_env env;
  string test_name;
  logic [31:0] ce_base;
  logic [31:0] ue_base;

  function new(sea_tb_env env, string test_name);
    this.env = env;
    this.test_name = test_name;
  endfunction

  task counts(output logic [31:0] ce, output logic [31:0] ue);
    env.apb.read_ok(REG_ERR_CE_COUNT, ce);
    env.apb.read_ok(REG_ERR_UE_COUNT, ue);
  endtask

  task clear();
    env.apb.write_ok(REG_ERR_STATUS, STATUS_VALID | STATUS_LOST);
    env.apb.write_ok(REG_IRQ_STATUS, 32'h7);
    counts(ce_base, ue_base);
  endtask

  // the log after a number of protocol error events, the first one for a bank; a response
  // names no line, so its record has a zero line address, set and way
  task expect_events(int unsigned events, int unsigned bank, bit no_line, string what);
    logic [31:0] status;
    logic [31:0] type_value;
    logic [31:0] location;
    logic [31:0] address_low;
    logic [31:0] address_high;
    logic [31:0] ce;
    logic [31:0] ue;
    env.wait_cycles(64);
    env.apb.read_ok(REG_ERR_STATUS, status);
    env.apb.read_ok(REG_ERR_TYPE, type_value);
    env.apb.read_ok(REG_ERR_LOC, location);
    env.apb.read_ok(REG_ERR_ADDR_LO, address_low);
    env.apb.read_ok(REG_ERR_ADDR_HI, address_high);
    counts(ce, ue);
    void'(sea_tb_report::check(
        status[3:0] == (STATUS_VALID | STATUS_UE | (events > 1 ? STATUS_OVERFLOW : 32'h0)),
        test_name,
        $sformatf(
            "%s: ERR_STATUS 0x%0h after %0d events", what, status, events)
    ));
    void'(sea_tb_report::check(
        type_value[3:0] == ERR_PROTOCOL && location[6:4] == 3'(bank),
        test_name,
        $sformatf(
            "%s: ERR_TYPE %0d bank %0d, expected %0d bank %0d",
            what,
            type_value[3:0],
            location[6:4],
            ERR_PROTOCOL,
            bank)
    ));
    if (no_line) begin
      void'(sea_tb_report::check(
          address_low == 0 && address_high == 0 && location[3:0] == 0 && location[31:16] == 0,
          test_name,
          $sformatf(
              "%s: ERR_ADDR 0x%0h_%0h ERR_LOC 0x%0h, expected a zero line, set and way",
              what,
              address_high,
              address_low,
              location)
      ));
    end
    void'(sea_tb_report::check(
        ce == ce_base && ue == ue_base + events,
        test_name,
        $sformatf(
            "%s: ERR_CE_COUNT %0d ERR_UE_COUNT %0d, expected %0d and %0d",
            what,
            ce,
            ue,
            ce_base,
            ue_base + events)
    ));
    clear();
  endtask
endclass

// Every stray link response of the faulty home mode: a grant and a Retry naming an MSHR whose
// request has not left, a Retry after grant beats, a GrantS for RdOwn and, in the D build, a
// snoop to a device-bias line and host write data with no HostWr. Each is one ERR_PROTOCOL event
// that changes nothing, and ordinary traffic on the same lines then matches the model.
class sea_test_dir_home_stray extends sea_test_base;
  // request credits the home keeps back, so misses wait in allocated MSHRs
  localparam int unsigned HELD_CREDIT_CYCLES = 100000;

  string test_name;
  sea_protocol_log log;
  sea_home_faults faults;
  sea_device_window window;
  logic [LINE_ADDR_W-1:0] lines[$];
  int unsigned expected_strays;

  function new(sea_tb_env env);
    super.new(env);
    test_name = "dir_home_stray";
    log = new(env, test_name);
    budget = 400000;
    faults = env.host.attach_faults();
    if (sea_tb_cfg::device_mem) begin
      window = new(env);
    end
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
    env.host.home.snoop_race_percent = 0;
    env.host.home.retry_percent = 0;
    env.host.home.fixed_latency = 1'b1;
  endfunction

  function int unsigned answered_requests(longint since);
    int unsigned count;
    count = 0;
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].cycle >= since && env.watch.requests[i].answered >= 0) begin
        count++;
      end
    end
    return count;
  endfunction

  function int unsigned fetches(logic [LINE_ADDR_W-1:0] line, longint since);
    int unsigned count;
    count = 0;
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since &&
          env.watch.requests[i].op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE}) begin
        count++;
      end
    end
    return count;
  endfunction

  // a grant and a Retry for MSHRs that wait for request credits
  task unsent_strays();
    sea_axi_item items[$];
    sea_axi_item item;
    link_tag_t grant_tag;
    link_tag_t retry_tag;
    longint since;
    int unsigned count;
    count = sea_tb_cfg::mshrs + D2H_REQ_CREDITS + 8;
    since = longint'(sea_tb_report::cycle);
    env.host.home.credit_delay[D2H_REQ] = HELD_CREDIT_CYCLES;
    for (int unsigned i = 0; i < count; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = fresh_line(i / sea_tb_cfg::banks, i % sea_tb_cfg::banks);
      env.model.init_line(line);
      touch(line);
      lines.push_back(line);
      item = env.load_item({line, 6'd0}, 2);
      items.push_back(item);
    end

    // a port stops taking reads at its outstanding limit, so they are posted apart
    fork
      foreach (items[i]) begin
        env.masters[port_of(i)].post(items[i]);
      end
    join_none

    // every credit spent and answered; the freed MSHRs take the next misses and cannot send
    repeat (5000) begin
      if (answered_requests(since) >= D2H_REQ_CREDITS) begin
        break;
      end
      env.wait_cycles(1);
    end
    env.wait_cycles(40);
    void'(sea_tb_report::check(
        answered_requests(since) == D2H_REQ_CREDITS && env.watch.requests.size() != 0,
        test_name,
        $sformatf(
            "%0d requests answered with %0d request credits",
            answered_requests(since),
            D2H_REQ_CREDITS)
    ));
    if (!faults.guess_unsent(0, grant_tag) || !faults.guess_unsent(1, retry_tag)) begin
      sea_tb_report::error(test_name, "no MSHR with an answered last request to guess");
      return;
    end
    sea_tb_report::info(test_name, $sformatf(
                        "stray GrantE to %s and Retry to %s", tag_name(grant_tag), tag_name(retry_tag)));
    faults.stray_unsent(grant_tag, HRSP_GRANT_E);
    faults.stray_unsent(retry_tag, HRSP_RETRY);
    expected_strays += 2;
    log.expect_events(2, grant_tag.bank, 1'b1, "grant and Retry for unsent requests");

    // credits back: every miss completes once, with the home's own grant
    env.host.home.credit_delay[D2H_REQ] = 0;
    foreach (items[i]) begin
      items[i].wait_done();
    end
    foreach (lines[i]) begin
      void'(sea_tb_report::check(
          fetches(lines[i], since) == 1,
          test_name,
          $sformatf(
              "line 0x%0h sent %0d requests for one miss", lines[i], fetches(lines[i], since))
      ));
    end
  endtask

  // a Retry after the grant beats of a RdShared, and a GrantS with data for a RdOwn
  task live_strays();
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    longint since;
    for (int unsigned i = 0; i < 4; i++) begin
      line = fresh_line(900 + i, i % sea_tb_cfg::banks);
      env.model.init_line(line);
      lines.push_back(line);
      since = longint'(sea_tb_report::cycle);
      if (i < 2) begin
        faults.grant_s_for_own = 1;
        store_line(port_of(i), line, random_line(), item);
        log.expect_events(1, env.bank_of(line), 1'b1, "GrantS for RdOwn");
        void'(sea_tb_report::check(
            item.bresp == RESP_OKAY && env.host.home.device_state(line) == MESI_M,
            test_name,
            $sformatf(
                "store after a stray GrantS: BRESP %0d, home records %s",
                item.bresp,
                state_name(
                    env.host.home.device_state(line)
                ))
        ));
      end else begin
        faults.retry_after_beats = 1;
        load_line(port_of(i), line, item);
        log.expect_events(1, env.bank_of(line), 1'b1, "Retry after grant beats");
        void'(sea_tb_report::check(
            item.rresp[0] == RESP_OKAY && item.rresp[1] == RESP_OKAY,
            test_name,
            "load after a stray Retry did not get OKAY"
        ));
      end
      void'(sea_tb_report::check(
          fetches(line, since) == 1,
          test_name,
          $sformatf(
              "line 0x%0h sent %0d requests around a stray response", line, fetches(line, since))
      ));
      expected_strays++;
    end
    void'(sea_tb_report::check(
        env.host.protocol.stray_retries_before_beats == 0,
        test_name,
        $sformatf(
            "%0d stray Retries reached the device before any grant beat",
            env.host.protocol.stray_retries_before_beats)
    ));
  endtask

  // snoops to device-bias lines held M and E: RspI, logged, and the lines stay
  task snoop_strays();
    logic [LINE_ADDR_W-1:0] modified;
    logic [LINE_ADDR_W-1:0] exclusive;
    sea_axi_item item;
    logic [31:0] misses_before;
    logic [31:0] misses_after;
    int index;
    longint since;
    modified  = window.line(0, 3);
    exclusive = window.line(2, 5);
    store_line(0, modified, random_line(), item);
    load_line(port_of(1), exclusive, item);
    env.wait_cycles(20);
    log.clear();
    for (int unsigned i = 0; i < 2; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line  = i == 0 ? modified : exclusive;
      since = longint'(sea_tb_report::cycle);
      void'(sea_tb_report::check(
          faults.stray_snoop(line, i == 0 ? SNP_INV : SNP_SHARED),
          test_name,
          "no snoop id free for a stray snoop"
      ));
      sea_test_steps::wait_snoop(env, line, since, 400, index);
      void'(sea_tb_report::check(
          index >= 0 && env.watch.snoops[index].answer == SRSP_I,
          test_name,
          $sformatf(
              "snoop to device-bias line 0x%0h: answer %s, expected RspI",
              line,
              index >= 0 ? snoop_response_name(
                  env.watch.snoops[index].answer
              ) : "none")
      ));
      log.expect_events(1, env.bank_of(line), 1'b0, "snoop to a device-bias line");
      expected_strays++;
    end

    // both lines still present: loads hit and return the model's values
    env.apb.read_ok(REG_CNT_MISS, misses_before);
    load_line(0, modified, item);
    load_line(port_of(1), exclusive, item);
    env.wait_cycles(4);
    env.apb.read_ok(REG_CNT_MISS, misses_after);
    void'(sea_tb_report::check(
        misses_after == misses_before,
        test_name,
        $sformatf(
            "%0d misses on device-bias lines after stray snoops", misses_after - misses_before)
    ));
  endtask

  // two beats of a host tag the home does not use
  task host_data_strays();
    faults.stray_host_data((1 << HOST_TAG_W) - 1, 1'b0, random_line());
    faults.stray_host_data((1 << HOST_TAG_W) - 1, 1'b1, random_line());
    log.expect_events(2, 0, 1'b0, "host write data without HostWr");
    expected_strays += 2;
  endtask

  // ordinary traffic on the same lines from every port and the second agent
  task traffic();
    sea_axi_item items[$];
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] pool[$];
    for (int unsigned i = 0; i < lines.size(); i += 3) begin
      pool.push_back(lines[i]);
    end
    if (window != null) begin
      window.add_lines(pool);
    end
    foreach (pool[i]) begin
      env.model.init_line(pool[i]);
      touch(pool[i]);
    end
    for (int unsigned round = 0; round < 3; round++) begin
      foreach (pool[i]) begin
        if ((i + round) % 3 == 0) begin
          item = env.store_item({pool[i], 6'(($urandom % 2) * 32)}, random_beat(),
                                $urandom);
        end else begin
          item = env.load_item({pool[i], 6'd0}, 2);
        end
        env.masters[port_of(i + round)].post(item);
        items.push_back(item);
      end
      foreach (items[i]) begin
        items[i].wait_done();
      end
      items.delete();
      foreach (pool[i]) begin
        if ((i + round) % 4 == 1 && (window == null || window.device.page_of(
                pool[i]
            ) != window.DEV_BASE)) begin
          env.host.peer.start(pool[i], round % 2 ? PEER_STORE : PEER_LOAD);
          repeat (4000) begin
            if (env.host.peer.outstanding() == 0) begin
              break;
            end
            env.wait_cycles(1);
          end
        end
      end
    end
  endtask

  virtual task body();
    if (window != null) begin
      window.open();
    end
    env.wait_cycles(50);
    log.clear();
    unsent_strays();
    live_strays();
    if (window != null) begin
      snoop_strays();
      host_data_strays();
    end
    void'(sea_tb_report::check(
        faults.sent() == expected_strays,
        test_name,
        $sformatf(
            "faulty home sent %0d strays, the test counted %0d", faults.sent(), expected_strays)
    ));
    sea_tb_report::info(test_name, faults.statistics());
    traffic();
    env.final_readback(touched);
    if (window != null) begin
      window.finish(touched, test_name);
    end
  endtask
endclass

// One stray grant beat a cycle into one bank for 32 cycles. The bank's error queue passes one
// event a cycle, so every event is counted and none is lost, and OVERFLOW stays set until
// software clears the record.
class sea_test_dir_err_overflow extends sea_test_base;
  localparam int unsigned BURST = 32;
  localparam logic [31:0] STATUS_VALID = 32'h1;
  localparam logic [31:0] STATUS_OVERFLOW = 32'h2;
  localparam logic [31:0] STATUS_UE = 32'h4;

  string test_name;
  sea_protocol_log log;

  function new(sea_tb_env env);
    super.new(env);
    test_name = "dir_err_overflow";
    log = new(env, test_name);
    budget = 100000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
  endfunction

  // grant beats for the last MSHR of bank 0, idle in this test
  task burst(int unsigned beats);
    longint unsigned start;
    int unsigned mshr;
    start = env.host.home.cycle + 10;
    mshr  = sea_tb_cfg::mshrs / sea_tb_cfg::banks - 1;
    for (int unsigned k = 0; k < beats; k++) begin
      home_data_item_t beat;
      beat.ready = start + k;
      beat.target = 0;
      beat.message = '0;
      beat.message.kind = HDATA_GRANT;
      beat.message.tag = LINK_TAG_W'(make_tag(1'b0, 0, mshr, (k / 2) % (1 << MSHR_GEN_W)));
      beat.message.beat = k[0];
      beat.message.data = random_beat();
      env.host.protocol.stray_beats_expected++;
      env.host.home.data_queue.push_back(beat);
    end
    env.wait_cycles(beats + 100);
  endtask

  task expect_status(logic [31:0] expected, string what);
    logic [31:0] status;
    env.apb.read_ok(REG_ERR_STATUS, status);
    void'(sea_tb_report::check(
        status[3:0] == expected[3:0],
        test_name,
        $sformatf(
            "%s: ERR_STATUS 0x%0h, expected 0x%0h", what, status[3:0], expected[3:0])
    ));
  endtask

  virtual task body();
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    logic [31:0] ce;
    logic [31:0] ue;
    env.wait_cycles(100);
    log.clear();

    // the burst fills the record once and sets OVERFLOW, and no event is lost
    burst(BURST);
    expect_status(STATUS_VALID | STATUS_OVERFLOW | STATUS_UE, "after the burst");
    error_counts(ce, ue);
    void'(sea_tb_report::check(
        ce == log.ce_base && ue == log.ue_base + BURST,
        test_name,
        $sformatf(
            "burst of %0d events: ERR_CE_COUNT %0d ERR_UE_COUNT %0d, expected %0d and %0d",
            BURST,
            ce,
            ue,
            log.ce_base,
            log.ue_base + BURST)
    ));

    // OVERFLOW is not cleared by writing it, nor by traffic without errors
    env.apb.write_ok(REG_ERR_STATUS, STATUS_OVERFLOW);
    expect_status(STATUS_VALID | STATUS_OVERFLOW | STATUS_UE, "after writing 1 to OVERFLOW");
    line = fresh_line(40, 0);
    env.model.init_line(line);
    store_line(0, line, random_line(), item);
    load_line(0, line, item);
    expect_status(STATUS_VALID | STATUS_OVERFLOW | STATUS_UE, "after a store and a load");

    // W1C of VALID clears the record with OVERFLOW
    env.apb.write_ok(REG_ERR_STATUS, STATUS_VALID);
    expect_status(32'h0, "after W1C of VALID");

    // a second, shorter burst sets it again
    log.counts(log.ce_base, log.ue_base);
    burst(6);
    log.expect_events(6, 0, 1'b1, "second burst");
    env.final_readback(touched);
  endtask
endclass
