typedef struct {
  err_report_t report;
  longint      cycle;
} error_event_t;

class sea_bank_env;
  virtual sea_bank_tb_if tb_vif;
  virtual sea_req_if req_vif;
  virtual sea_bank_ctrl_if ctrl_vif;
  sea_bank_settings settings;
  sea_bank_model model;
  sea_bank_req_driver driver;
  sea_bank_rsp_monitor monitor;
  sea_bank_home home;
  sea_bank_snooper snooper;
  sea_bank_op_driver ops;
  longint cycle;

  // control interface
  inj_cfg_t inj;
  int unsigned inj_done_count;
  error_event_t error_events[$];
  bit swept;
  longint sweep_done_cycle;
  longint reset_release_cycle;
  int unsigned last_sweep_set;
  bit sweep_started;

  // event pulses
  int unsigned event_hits;
  int unsigned event_misses;
  int unsigned event_snoops;
  int unsigned event_writebacks;
  int unsigned event_retries;

  // watchdog
  longint max_cycles;
  longint stall_limit;
  longint last_progress;
  bit stopped;

  function new(virtual sea_bank_tb_if tb_vif, virtual sea_req_if req_vif,
               virtual sea_rsp_if rsp_vif, virtual sea_lreq_if lreq_vif,
               virtual sea_lrsp_if lrsp_vif, virtual sea_snp_if snp_vif,
               virtual sea_ldata_if snp_data_vif, virtual sea_ldata_if wb_data_vif,
               virtual sea_bank_ctrl_if ctrl_vif, sea_bank_settings settings);
    this.tb_vif = tb_vif;
    this.req_vif = req_vif;
    this.ctrl_vif = ctrl_vif;
    this.settings = settings;
    model = new();
    driver = new(req_vif, model);
    monitor = new(rsp_vif, model);
    home = new(lreq_vif, lrsp_vif, settings, model);
    snooper = new(snp_vif, home, model);
    snooper.data_vif = snp_data_vif;
    home.wb_vif = wb_data_vif;
    home.snooper = snooper;
    inj = '0;
    ops = null;
    max_cycles = 300000;
    stall_limit = 4000;
  endfunction

  task run_ticks();
    forever begin
      @(negedge tb_vif.clk);
      cycle++;
      sea_bank_log::cycle = cycle;
      home.now = cycle;
      snooper.now = cycle;
      drive_all();
      #1;
      sample_all();
    end
  endtask

  function void drive_all();
    if (!tb_vif.rst_n) begin
      req_vif.valid = 1'b0;
      req_vif.req   = '0;
      monitor.drive();
      home.lreq_vif.ready = 1'b0;
      home.wb_vif.ready = 1'b0;
      snooper.data_vif.ready = 1'b0;
      home.lrsp_vif.rsp_valid = 1'b0;
      home.lrsp_vif.data_valid = 1'b0;
      snooper.vif.snp_valid = 1'b0;
      snooper.vif.rsp_ready = 1'b0;
      ctrl_vif.inj = '0;
      if (ops != null) ops.reset();
      return;
    end
    driver.drive();
    if (ops != null) ops.drive();
    monitor.drive();
    home.drive();
    snooper.drive();
    ctrl_vif.inj = inj;
  endfunction

  function void sample_all();
    if (!tb_vif.rst_n) begin
      reset_release_cycle = cycle;
      return;
    end
    check_sweep();
    if (req_vif.valid && req_vif.ready) begin
      last_progress = cycle;
    end
    if (monitor.vif.valid && monitor.vif.ready) begin
      last_progress = cycle;
    end
    driver.sample(cycle);
    monitor.sample(cycle);
    if (ops != null) begin
      ops.sample(cycle);
      if (ops.last_activity > last_progress) last_progress = ops.last_activity;
    end
    snooper.sample();
    home.sample();
    if (ctrl_vif.err_valid) begin
      error_event_t event_entry;
      event_entry.report = ctrl_vif.err;
      event_entry.cycle  = cycle;
      error_events.push_back(event_entry);
      sea_bank_log::info($sformatf(
                         "error report type %0d line %h set %0d way %0d word %0d syndrome %h",
                         ctrl_vif.err.kind,
                         ctrl_vif.err.line,
                         ctrl_vif.err.set,
                         ctrl_vif.err.way,
                         ctrl_vif.err.word,
                         ctrl_vif.err.syndrome
                         ));
    end
    event_hits += ctrl_vif.events.hit;
    event_misses += ctrl_vif.events.miss;
    event_snoops += ctrl_vif.events.snoop;
    event_writebacks += ctrl_vif.events.writeback;
    event_retries += ctrl_vif.events.retry;
    if (ctrl_vif.inj_done) begin
      inj_done_count++;
      inj.arm = 1'b0;
    end
    if (home.last_activity > last_progress) begin
      last_progress = home.last_activity;
    end
    watchdog();
  endfunction

  function void check_sweep();
    if (!swept) begin
      if (req_vif.valid && req_vif.ready && !ctrl_vif.sweep_done) begin
        sea_bank_log::error("request accepted before sweep_done");
      end
      if (ctrl_vif.sweep_set < last_sweep_set || ctrl_vif.sweep_set > last_sweep_set + 1) begin
        sea_bank_log::error(
            $sformatf(
            "sweep_set moved from %0d to %0d in one cycle", last_sweep_set, ctrl_vif.sweep_set));
      end
      last_sweep_set = ctrl_vif.sweep_set;
      if (ctrl_vif.sweep_done) begin
        swept = 1'b1;
        sweep_done_cycle = cycle;
      end
    end else if (!ctrl_vif.sweep_done) begin
      sea_bank_log::error("sweep_done fell after the sweep");
      swept = 1'b0;
    end
  endfunction

  function bit busy();
    return !driver.idle_now() || model.expects.size() != 0 || !snooper.idle() || !home.idle()
        || (ops != null && !ops.idle());
  endfunction

  function void watchdog();
    if (stopped) begin
      return;
    end
    if (cycle > max_cycles) begin
      sea_bank_log::error($sformatf("watchdog: test ran past %0d cycles", max_cycles));
      stopped = 1'b1;
    end else if (busy() && cycle - last_progress > stall_limit) begin
      sea_bank_log::error($sformatf(
                          "watchdog: no progress for %0d cycles (%0d requests, %0d snoops outstanding)",
                          stall_limit,
                          model.expects.size(),
                          snooper.outstanding.size()
                          ));
      stopped = 1'b1;
    end
  endfunction

  // test helpers
  task wait_cycles(int unsigned count);
    repeat (count) @(posedge tb_vif.clk);
  endtask

  task wait_sweep();
    while (!swept && !stopped) begin
      @(posedge tb_vif.clk);
    end
  endtask

  task wait_idle(longint limit = 20000);
    longint start;
    int unsigned quiet;
    start = cycle;
    quiet = 0;
    while (quiet < 20 && !stopped) begin
      @(posedge tb_vif.clk);
      quiet = busy() ? 0 : quiet + 1;
      if (cycle - start > limit) begin
        sea_bank_log::error($sformatf("bank not idle after %0d cycles", limit));
        return;
      end
    end
  endtask

  task wait_done(int unsigned serial, longint limit = 5000);
    longint start;
    start = cycle;
    while (!model.done(
        serial
    ) && !stopped) begin
      @(posedge tb_vif.clk);
      if (cycle - start > limit) begin
        sea_bank_log::error($sformatf("request %0d not answered within %0d cycles", serial, limit));
        return;
      end
    end
  endtask

  task wait_sent(line_addr_t line, d2h_req_op_e op, int unsigned nth, output link_request_t found,
                 input longint limit = 2000);
    longint start;
    start = cycle;
    while (!home.find_sent(
        line, op, nth, found
    ) && !stopped) begin
      @(posedge tb_vif.clk);
      if (cycle - start > limit) begin
        sea_bank_log::error(
            $sformatf("link request op %0d for line %h not sent within %0d cycles", op, line, limit
            ));
        return;
      end
    end
  endtask

  task wait_answer(line_addr_t line, int unsigned nth, output snoop_answer_t found,
                   input longint limit = 2000);
    longint start;
    start = cycle;
    while (!snooper.find_answer(
        line, nth, found
    ) && !stopped) begin
      @(posedge tb_vif.clk);
      if (cycle - start > limit) begin
        sea_bank_log::error($sformatf("snoop of line %h not answered within %0d cycles", line, limit
                            ));
        return;
      end
    end
  endtask

  function bank_req_t blank_request(req_op_e op, line_addr_t line);
    bank_req_t req;
    req = '0;
    req.op = op;
    req.line = line;
    req.stream = STREAM_ID_W'($urandom());
    req.beats = 2'b11;
    if (op == REQ_LOAD) begin
      case ($urandom_range(
          3
      ))
        0: req.beats = 2'b01;
        1: req.beats = 2'b10;
        default: req.beats = 2'b11;
      endcase
    end
    return req;
  endfunction

  function int unsigned load(line_addr_t line, int unsigned gap = 0, int port = -1,
                             bit expect_error = 0);
    return driver.submit(blank_request(REQ_LOAD, line), gap, expect_error, port);
  endfunction

  function int unsigned store(line_addr_t line, line_data_t data, byte_mask_t mask,
                              int unsigned gap = 0, int port = -1, bit expect_error = 0);
    bank_req_t req;
    req = blank_request(REQ_STORE, line);
    req.data = data;
    req.mask = mask;
    return driver.submit(req, gap, expect_error, port);
  endfunction

  function int unsigned atomic(line_addr_t line, amo_op_e op, bit wide, int unsigned offset,
                               logic [63:0] operand, logic [63:0] compare, int unsigned gap = 0,
                               int port = -1, bit expect_error = 0);
    bank_req_t   req;
    int unsigned width;
    req = blank_request(REQ_AMO, line);
    width = wide ? 8 : 4;
    req.data = random_line();
    req.amo_op = op;
    req.amo_wide = wide;
    req.amo_offset = LINE_OFF_W'(offset);
    req.amo_compare = compare;
    req.mask = '0;
    for (int b = 0; b < width; b++) begin
      req.data[(offset+b)*8+:8] = operand[b*8+:8];
      req.mask[offset+b] = 1'b1;
    end
    return driver.submit(req, gap, expect_error, port);
  endfunction

  // error reports: a test takes the ones it expects, any other fails it
  function bit take_error(err_type_e kind, line_addr_t line, bit match_line,
                          output error_event_t found);
    foreach (error_events[i]) begin
      if (error_events[i].report.kind == kind && (!match_line || error_events[i].report.line == line))
      begin
        found = error_events[i];
        error_events.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task expect_error_report(err_type_e kind, line_addr_t line, bit match_line = 1,
                           longint limit = 200);
    error_event_t found;
    take_error_report(kind, line, match_line, limit, found);
  endtask

  task take_error_report(err_type_e kind, line_addr_t line, bit match_line, longint limit,
                         output error_event_t found);
    longint start;
    start = cycle;
    found.report = '0;
    while (!take_error(
        kind, line, match_line, found
    )) begin
      @(posedge tb_vif.clk);
      if (cycle - start > limit || stopped) begin
        sea_bank_log::error($sformatf("no error report of type %0d for line %h", kind, line));
        return;
      end
    end
  endtask

  task inject(inj_target_e target, int unsigned bit0, int unsigned bit1, bit double_bit,
              bit both_copies, int unsigned word);
    inj_cfg_t cfg;
    cfg = '0;
    cfg.arm = 1'b1;
    cfg.target = target;
    cfg.double_bit = double_bit;
    cfg.both_copies = both_copies;
    cfg.bank = BANK_IDX_W'(settings.bank_index);
    cfg.word = WORD_IDX_W'(word);
    cfg.bit0 = 7'(bit0);
    cfg.bit1 = 7'(bit1);
    inj = cfg;
  endtask

  task wait_injected(longint limit = 2000);
    longint start;
    start = cycle;
    while (inj.arm && !stopped) begin
      @(posedge tb_vif.clk);
      if (cycle - start > limit) begin
        sea_bank_log::error("injection not applied");
        inj.arm = 1'b0;
        return;
      end
    end
  endtask

  // a replayed request reaches the tag pipeline again, so hits and misses are only
  // bounded below
  function void check_events();
    int unsigned snoops;
    int unsigned writebacks;
    int unsigned retries;
    snoops = snooper.answers.size();
    writebacks = 0;
    foreach (home.sent[i]) begin
      if (home.sent[i].op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN}) begin
        writebacks++;
      end
    end
    retries = 0;
    foreach (home.delivered[i]) begin
      if (home.delivered[i].rsp.op == HRSP_RETRY) begin
        retries++;
      end
    end
    if (event_snoops != snoops || event_writebacks != writebacks || event_retries != retries ||
        event_hits + event_misses < driver.accepted) begin
      sea_bank_log::error($sformatf(
                          "events: %0d snoop, %0d writeback, %0d retry, %0d hit + %0d miss pulses for %0d snoops, %0d writebacks, %0d Retry and %0d requests",
                          event_snoops,
                          event_writebacks,
                          event_retries,
                          event_hits,
                          event_misses,
                          snoops,
                          writebacks,
                          retries,
                          driver.accepted
                          ));
    end
  endfunction

  // the end of every test
  function void final_checks();
    if (model.expects.size() != 0) begin
      sea_bank_log::error($sformatf("%0d requests never answered", model.expects.size()));
    end
    if (snooper.outstanding.size() != 0) begin
      sea_bank_log::error($sformatf("%0d snoops never answered", snooper.outstanding.size()));
    end
    if (ops != null && (ops.open_ops() != 0 || ops.queue.size() != 0 || ops.presenting)) begin
      sea_bank_log::error($sformatf(
                          "%0d line operations never done, %0d never accepted",
                          ops.open_ops(),
                          ops.queue.size() + int'(ops.presenting)
                          ));
    end
    foreach (error_events[i]) begin
      sea_bank_log::error($sformatf(
                          "unexpected error report type %0d line %h",
                          error_events[i].report.kind,
                          error_events[i].report.line
                          ));
    end
  endfunction
endclass
