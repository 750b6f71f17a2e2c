// a burst of protocol errors into one bank: the bank's error queue drops what finds it full,
// and ERR_STATUS.LOST says so
class sea_test_dir_err_burst extends sea_test_base;
  // two reports a cycle, a stray response and a stray grant beat, for this many cycles
  localparam int unsigned BURST_CYCLES = 8;
  localparam int unsigned ERR_QUEUE_ENTRIES = 4;
  localparam logic [31:0] STATUS_VALID = 32'h1;
  localparam logic [31:0] STATUS_OVERFLOW = 32'h2;
  localparam logic [31:0] STATUS_UE = 32'h4;
  localparam logic [31:0] STATUS_LOST = 32'h8;

  logic [31:0] ce_count;
  logic [31:0] ue_count;

  function new(sea_tb_env env);
    super.new(env);
    budget = 100000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
  endfunction

  task expect_status(logic [31:0] expected, string what);
    logic [31:0] status;
    env.apb.read_ok(REG_ERR_STATUS, status);
    void'(sea_tb_report::check(
        status[3:0] == expected[3:0],
        "test",
        $sformatf(
            "%s: ERR_STATUS 0x%0h, expected 0x%0h", what, status, expected)
    ));
  endtask

  // stray messages to bank 0: WbAck for an idle victim entry, grant beats for an idle mshr,
  // whose generations keep the beats of one tag apart
  task burst(int unsigned cycles);
    longint unsigned start;
    int unsigned mshr;
    start = env.host.home.cycle + 20;
    mshr  = sea_tb_cfg::mshrs / sea_tb_cfg::banks - 1;
    for (int unsigned k = 0; k < cycles; k++) begin
      home_rsp_item_t  rsp;
      home_data_item_t beat;
      rsp.ready = start;
      rsp.message.op = HRSP_WB_ACK;
      rsp.message.with_data = 1'b0;
      rsp.message.tag = make_tag(1'b1, 0, VICTIMS_PER_BANK - 1, 0);
      rsp.line = '0;
      rsp.closes_request = 1'b0;
      env.host.protocol.stray_responses_expected++;
      env.host.home.rsp_queue.push_back(rsp);
      beat.ready = start;
      beat.target = 0;
      beat.message = '0;
      beat.message.kind = HDATA_GRANT;
      beat.message.tag = LINK_TAG_W'(make_tag(1'b0, 0, mshr, (k / 2) % (1 << MSHR_GEN_W)));
      beat.message.beat = k[0];
      beat.message.data = random_beat();
      env.host.protocol.stray_beats_expected++;
      env.host.home.data_queue.push_back(beat);
    end
    env.wait_cycles(200);
  endtask

  virtual task body();
    logic [31:0] ce;
    logic [31:0] ue;
    int unsigned logged;
    int unsigned sent;
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;

    env.wait_cycles(200);
    clear_error_log();
    env.apb.write_ok(REG_ERR_STATUS, STATUS_LOST);
    expect_status(32'h0, "before the burst");
    error_counts(ce_count, ue_count);

    // a single stray response is logged and loses nothing
    burst(1);
    expect_status(STATUS_VALID | STATUS_OVERFLOW | STATUS_UE, "one stray response and beat");
    error_counts(ce, ue);
    void'(sea_tb_report::check(
        ce == ce_count && ue == ue_count + 2,
        "test",
        $sformatf(
            "one stray response and beat: CE %0d UE %0d, expected CE %0d UE %0d",
            ce,
            ue,
            ce_count,
            ue_count + 2)
    ));
    clear_error_log();
    expect_status(32'h0, "after W1C of VALID");
    error_counts(ce_count, ue_count);

    // two reports a cycle into a queue of four that passes one a cycle: at least one a cycle is
    // logged, at most the queue's entries more, and the rest are dropped
    sent = 2 * BURST_CYCLES;
    burst(BURST_CYCLES);
    expect_status(STATUS_VALID | STATUS_OVERFLOW | STATUS_UE | STATUS_LOST, "burst");
    error_counts(ce, ue);
    logged = ue - ue_count;
    void'(sea_tb_report::check(
        ce == ce_count && logged >= BURST_CYCLES && logged <= BURST_CYCLES + ERR_QUEUE_ENTRIES
        && logged < sent,
        "test",
        $sformatf(
            "burst of %0d reports: CE %0d (expected %0d), %0d logged, expected %0d to %0d",
            sent,
            ce,
            ce_count,
            logged,
            BURST_CYCLES,
            BURST_CYCLES + ERR_QUEUE_ENTRIES)
    ));
    sea_tb_report::info("test", $sformatf("burst of %0d reports, %0d logged", sent, logged));

    // LOST clears on its own, and clearing VALID leaves it as it is
    env.apb.write_ok(REG_ERR_STATUS, STATUS_LOST);
    expect_status(STATUS_VALID | STATUS_OVERFLOW | STATUS_UE, "after W1C of LOST");
    burst(BURST_CYCLES);
    clear_error_log();
    expect_status(STATUS_LOST, "after a second burst and W1C of VALID");
    env.apb.write_ok(REG_ERR_STATUS, STATUS_LOST);
    expect_status(32'h0, "after W1C of LOST");
    clear_error_log();

    // the bank still serves its lines after the bursts
    line = fresh_line(5100, 0);
    env.model.init_line(line);
    store_line(0, line, random_line(), item);
    load_line(0, line, item);
    expect_status(32'h0, "after a store and a load");
    env.final_readback(touched);
  endtask
endclass
