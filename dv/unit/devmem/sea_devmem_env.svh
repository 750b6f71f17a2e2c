// environment and tests; expected values come from the interface specification's rules
class sea_devmem_env;
  localparam longint DEV_BASE = 64'h400;
  localparam longint DEV_PAGES = 64'h10_0000;
  localparam longint BIAS_BASE = 64'h400_0000;

  virtual sea_devmem_tb_if tb;
  virtual sea_bias_regs_if regs;
  virtual sea_err_if dev_err;
  virtual sea_err_if bias_err;

  int banks_count;
  sea_devmem_image expected;
  sea_devmem_slave slave;
  sea_devmem_bank_stub banks[];
  sea_devmem_host_stub host;

  longint cycle;
  err_report_t errors[$];
  int flip_done_count;
  int flip_refused_count;
  int hit_count;
  int miss_count;
  bit auto_grant;
  int grants_sent;
  int grant_delay = 20;

  string test_name;
  int test_errors;
  int passed;
  int failed;
  string failed_names[$];

  function new(int banks_count, virtual sea_devmem_tb_if tb, virtual sea_bias_regs_if regs,
               virtual sea_err_if dev_err, virtual sea_err_if bias_err,
               virtual sea_hostmem_if host_vif);
    this.banks_count = banks_count;
    this.tb = tb;
    this.regs = regs;
    this.dev_err = dev_err;
    this.bias_err = bias_err;
    expected = new();
    slave = new(tb);
    banks = new[banks_count];
    host = new(tb, host_vif);
  endfunction

  function void add_bank(int b, virtual sea_devmem_bank_if dev, virtual sea_bank_op_if ops,
                         virtual sea_bias_bank_if lookup);
    banks[b] = new(b, tb, dev, ops, lookup, expected);
  endfunction

  // addresses
  function line_t line_of(longint page, int index);
    return line_t'((DEV_BASE + page) * LINES_PER_PAGE + index);
  endfunction

  function line_t offset_of(line_t line);
    return line - line_t'(DEV_BASE * LINES_PER_PAGE);
  endfunction

  function line_t table_line(longint page);
    return line_t'((BIAS_BASE + (page / 64) * 8) / LINE_BYTES);
  endfunction

  function int bank_of(line_t line);
    return int'(line % banks_count);
  endfunction

  function line_data_t pattern();
    line_data_t value;
    for (int i = 0; i < LINE_W / 32; i++) value[32*i+:32] = $urandom();
    return value;
  endfunction

  function line_mask_t random_mask();
    return {$urandom(), $urandom()};
  endfunction

  // the table word of a page, in the slave's memory
  function void set_bias(longint page, bit device);
    line_t line = table_line(page);
    int word = int'(((BIAS_BASE + (page / 64) * 8) % LINE_BYTES) / 8);
    line_data_t value = slave.memory.read(line);
    value[word*64+int'(page%64)] = device;
    slave.memory.write(line, value, '1, 0);
  endfunction

  function bit bias_of(longint page);
    line_t line = table_line(page);
    int word = int'(((BIAS_BASE + (page / 64) * 8) % LINE_BYTES) / 8);
    line_data_t value = slave.memory.read(line);
    return value[word*64+int'(page%64)];
  endfunction

  // device memory content, in the slave and in the scoreboard
  function void preload(line_t line, line_data_t value);
    slave.memory.write(offset_of(line), value, '1, 0);
    expected.write(line, value, '1, 0);
  endfunction

  task check(bit condition, string message);
    if (!condition) begin
      test_errors++;
      $display("ERROR %s: %s (cycle %0d)", test_name, message, cycle);
    end
  endtask

  task wait_cycles(int count);
    repeat (count) @(negedge tb.clk);
  endtask

  task run();
    fork
      slave.run();
      host.run();
      foreach (banks[b]) begin
        automatic int k = b;
        fork
          banks[k].run();
        join_none
      end
      monitor();
    join_none
  endtask

  task monitor();
    forever begin
      @(negedge tb.clk);
      cycle++;
      #2;
      if (!tb.rst_n) continue;
      if (dev_err.valid) errors.push_back(dev_err.err);
      if (bias_err.valid) errors.push_back(bias_err.err);
      if (regs.flip_done) flip_done_count++;
      if (regs.flip_refused) flip_refused_count++;
      if (regs.bias_hit) hit_count++;
      if (regs.bias_miss) miss_count++;
      if (auto_grant && host.acquire_lines.size() > grants_sent &&
          cycle >= host.acquire_cycle + grant_delay) begin
        host.grant_now = 1;
        grants_sent++;
      end
    end
  endtask

  task reset_dut();
    tb.rst_n = 0;
    regs.flip_go = 0;
    regs.config_write = 0;
    regs.flip_page = '0;
    regs.flip_target = 0;
    regs.dev_window.base = PAGE_W'(DEV_BASE);
    regs.dev_window.limit = PAGE_W'(DEV_BASE + DEV_PAGES);
    regs.bias_base = ADDR_W'(BIAS_BASE);
    wait_cycles(4);
    slave.reset();
    slave.memory.clear();
    expected.clear();
    host.reset();
    foreach (banks[b]) banks[b].reset();
    errors.delete();
    flip_done_count = 0;
    flip_refused_count = 0;
    hit_count = 0;
    miss_count = 0;
    auto_grant = 0;
    grants_sent = 0;
    wait_cycles(2);
    tb.rst_n = 1;
    wait_cycles(2);
  endtask

  task flip(longint page, bit target);
    regs.flip_page = PAGE_W'(DEV_BASE + page);
    regs.flip_target = target;
    regs.flip_go = 1;
    @(negedge tb.clk);
    regs.flip_go = 0;
  endtask

  task wait_flip_done(int count, int limit = 20000);
    int waited = 0;
    while (flip_done_count < count && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    check(flip_done_count >= count, "software flip did not finish");
  endtask

  task wait_answered(int tag, int limit = 20000);
    int waited = 0;
    while (!host.answered(
        tag
    ) && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    check(host.answered(tag), $sformatf("host request %0d not answered", tag));
  endtask

  task wait_victim(int bank, int victim, int limit = 20000);
    int waited = 0;
    while (!banks[bank].victim_done[victim] && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    check(banks[bank].victim_done[victim], $sformatf("victim %0d of bank %0d not done", victim, bank
          ));
  endtask

  task wait_accepted(int bank, int limit = 2000);
    int waited = 0;
    while (banks[bank].writes.size() != 0 && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    check(banks[bank].writes.size() == 0, "victim write not accepted");
  endtask

  task wait_fill(int bank, int mshr, int limit = 20000);
    int waited = 0;
    while (!(banks[bank].fill_beats.exists(
        mshr
    ) && banks[bank].fill_beats[mshr] == 2) && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    check(banks[bank].fill_beats.exists(mshr) && banks[bank].fill_beats[mshr] == 2, $sformatf(
          "fill %0d of bank %0d missing", mshr, bank));
  endtask

  task wait_lookup(int bank, int mshr, int limit = 5000);
    int waited = 0;
    while (!banks[bank].answered.exists(
        mshr
    ) && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    check(banks[bank].answered.exists(mshr), "bias lookup not answered");
  endtask

  task wait_quiet(int limit = 20000);
    int waited = 0;
    while (waited < limit && !(slave.idle() && host.requests.size() == 0 &&
           host.beats.size() == 0 && host.credits == H2D_REQ_CREDITS && regs.flip_active == 0))
    begin
      wait_cycles(1);
      waited++;
    end
    check(waited < limit, "block did not go quiet");
    wait_cycles(4);
  endtask

  // device memory equals the scoreboard on every line it knows
  task check_memory();
    foreach (expected.data[line]) begin
      check(slave.memory.read(offset_of(line)) == expected.data[line], $sformatf(
            "device memory line %0h differs from the model", line));
    end
    check(slave.same_line_in_flight == 0, "two writes to one line were in flight at the slave");
    check(host.unexpected == 0, "unexpected host response, beat or credit");
    foreach (banks[b]) check(banks[b].unexpected_done == 0, "unexpected victim done");
  endtask

  function int count_errors(err_type_e kind);
    int n = 0;
    foreach (errors[i]) if (errors[i].kind == kind) n++;
    return n;
  endfunction

  function int count_writes(line_t offset);
    int n = 0;
    foreach (slave.write_log[i]) if (slave.write_log[i] == offset) n++;
    return n;
  endfunction

  function int count_reads(line_t offset);
    int n = 0;
    foreach (slave.read_log[i]) if (slave.read_log[i] == offset) n++;
    return n;
  endfunction

  `include "sea_devmem_tests.svh"

  task run_one(string name);
    test_name   = name;
    test_errors = 0;
    reset_dut();
    case (name)
      "host_read_write": test_host_read_write();
      "raw_waw_reorder": test_raw_waw_reorder();
      "host_write_behind_victim": test_host_write_behind_victim();
      "victim_cancel": test_victim_cancel();
      "flip_to_host": test_flip_to_host();
      "host_flip_parking": test_host_flip_parking();
      "flip_to_device": test_flip_to_device();
      "flip_same_bias": test_flip_same_bias();
      "host_read_same_bias_flip": test_host_read_same_bias_flip();
      "flip_refused": test_flip_refused();
      "table_miss": test_table_miss();
      "table_error": test_table_error();
      "failed_pages_full": test_failed_pages_full();
      "master_errors": test_master_errors();
      "outside_window": test_outside_window();
      "random": test_random();
      "reset_mid_traffic": test_reset_mid_traffic();
      "flip_time": test_flip_time();
      "flip_contexts": test_flip_contexts();
      "host_write_poison": test_host_write_poison();
      "host_flip_order": test_host_flip_order();
      default: check(0, "unknown test");
    endcase
    if (test_errors == 0) begin
      passed++;
      $display("TEST %s PASS", name);
    end else begin
      failed++;
      failed_names.push_back(name);
      $display("TEST %s FAIL", name);
    end
  endtask
endclass
