// HostWr merges under its masks, HostRd returns the merged line, an empty mask writes nothing
task test_host_read_write();
  line_t line = line_of(1, 3);
  line_data_t initial_value = pattern();
  line_data_t value = pattern();
  line_mask_t mask = random_mask();
  int write_tag;
  int read_tag;
  int empty_tag;
  preload(line, initial_value);
  write_tag = host.send(HREQ_WR, line, value, mask);
  expected.write(line, value, mask, 0);
  read_tag = host.send(HREQ_RD, line);
  wait_answered(read_tag);
  check(host.rsp_op[write_tag] == DRSP_HOST_WR_ACK, "HostWr not acknowledged");
  check(host.read_data[read_tag] == expected.read(line), "HostRd after HostWr: wrong data");
  check(!host.read_poison[read_tag], "HostRd poisoned");
  check(host.rsp_cycle[write_tag] <= host.rsp_cycle[read_tag], "same-line order broken");
  empty_tag = host.send(HREQ_WR, line, pattern(), '0);
  wait_answered(empty_tag);
  check(host.rsp_op[empty_tag] == DRSP_HOST_WR_ACK, "empty HostWr not acknowledged");
  wait_quiet();
  check(count_writes(offset_of(line)) == 1, "empty HostWr reached device memory");
  check_memory();
endtask

// victim write, then host writes and a read of the same line, with long random write latency
task test_raw_waw_reorder();
  int lines = 8;
  line_t line[8];
  int read_tag[8];
  line_data_t read_expected[8];
  slave.min_delay = 1;
  slave.max_delay = 120;
  for (int i = 0; i < lines; i++) begin
    line[i] = line_of(2 + i / 4, i * 5);
    preload(line[i], pattern());
  end
  for (int i = 0; i < lines; i++) begin
    int b = bank_of(line[i]);
    void'(banks[b].write_victim(line[i], pattern(), 0));
    wait_accepted(b);
    for (int k = 0; k < 2; k++) begin
      line_data_t value = pattern();
      line_mask_t mask = random_mask();
      void'(host.send(HREQ_WR, line[i], value, mask));
      expected.write(line[i], value, mask, 0);
    end
    read_tag[i] = host.send(HREQ_RD, line[i]);
    read_expected[i] = expected.read(line[i]);
  end
  for (int i = 0; i < lines; i++) begin
    wait_answered(read_tag[i]);
    check(host.read_data[read_tag[i]] == read_expected[i], $sformatf(
          "read after writes of line %0h: wrong data", line[i]));
  end
  wait_quiet();
  // a HostRd right behind a victim write of its line reads the victim's data
  for (int i = 0; i < lines; i++) begin
    int b = bank_of(line[i]);
    void'(banks[b].write_victim(line[i], pattern(), 0));
    wait_accepted(b);
    read_tag[i] = host.send(HREQ_RD, line[i]);
    read_expected[i] = expected.read(line[i]);
  end
  for (int i = 0; i < lines; i++) begin
    wait_answered(read_tag[i]);
    check(host.read_data[read_tag[i]] == read_expected[i], $sformatf(
          "read after victim write of line %0h: wrong data", line[i]));
  end
  wait_quiet();
  check_memory();
endtask

// a HostWr to a line whose victim write is on the master waits for its write response
task test_host_write_behind_victim();
  line_t line = line_of(3, 7);
  int b = bank_of(line);
  int victim;
  int tag;
  line_data_t value = pattern();
  line_mask_t mask = random_mask();
  preload(line, pattern());
  slave.min_delay = 150;
  slave.max_delay = 150;
  victim = banks[b].write_victim(line, pattern(), 0);
  wait_accepted(b);
  while (slave.writes.size() == 0) wait_cycles(1);
  slave.min_delay = 1;
  slave.max_delay = 3;
  tag = host.send(HREQ_WR, line, value, mask);
  expected.write(line, value, mask, 0);
  wait_answered(tag);
  wait_victim(b, victim);
  check(banks[b].victim_done_cycle[victim] < host.rsp_cycle[tag],
        "HostWrAck came before the earlier victim write's response");
  wait_quiet();
  check_memory();
endtask

// an unissued victim write whose data a snoop took is dropped and reported done
task test_victim_cancel();
  line_t blocker = line_of(4, 0);
  line_t line = line_of(4, 1);
  int b0 = bank_of(blocker);
  int b1 = bank_of(line);
  int victim;
  line_data_t old_value;
  line_data_t value = pattern();
  line_mask_t mask = random_mask();
  int tag;
  preload(line, pattern());
  slave.block_aw = 1;
  void'(banks[b0].write_victim(blocker, pattern(), 0));
  wait_accepted(b0);
  old_value = expected.read(line);
  victim = banks[b1].write_victim(line, pattern(), 0);
  wait_accepted(b1);
  // the snoop answer carried the victim's data, so the line keeps its old value here
  expected.write(line, old_value, '1, 0);
  wait_cycles(3);
  banks[b1].cancel_next = victim;
  wait_victim(b1, victim, 100);
  check(banks[b1].victim_cancelled[victim], "victim write not reported cancelled");
  slave.block_aw = 0;
  tag = host.send(HREQ_WR, line, value, mask);
  expected.write(line, value, mask, 0);
  wait_answered(tag);
  wait_quiet();
  check(count_writes(offset_of(line)) == 1, "cancelled victim write reached device memory");
  check_memory();
endtask

task check_flush(longint page, op_src_e source);
  int seen[int];
  foreach (banks[b]) begin
    check(banks[b].ops_seen.size() == LINES_PER_PAGE / banks_count, $sformatf(
          "bank %0d got %0d line operations", b, banks[b].ops_seen.size()));
    foreach (banks[b].ops_seen[i]) begin
      line_op_t op = banks[b].ops_seen[i];
      check(op.kind == MAINT_CLEAN_INV && !op.by_setway && op.source == source,
            "flip operation is not a clean-invalidate by line from its context");
      check(bank_of(op.line) == b, "flip operation sent to a bank that does not own the line");
      check(op.line / LINES_PER_PAGE == line_t'(DEV_BASE + page), "flip operation off the page");
      seen[int'(op.line%LINES_PER_PAGE)] = 1;
    end
  end
  check(seen.size() == LINES_PER_PAGE, "not every line of the page was flushed");
endtask

// software flip to host bias: flush, dirty lines written, table written, mark cleared
task test_flip_to_host();
  longint page = 5;
  int dirty_count = 0;
  set_bias(page, 1);
  for (int i = 0; i < LINES_PER_PAGE; i += 3) begin
    line_t line = line_of(page, i);
    banks[bank_of(line)].dirty[line] = pattern();
    dirty_count++;
  end
  flip(page, 0);
  wait_cycles(2);
  check(regs.flip_busy && regs.flip_active, "flip not busy");
  wait_flip_done(1);
  wait_quiet();
  check(!regs.flip_busy, "flip still busy");
  check_flush(page, OP_SRC_FLIP_SW);
  foreach (banks[b]) check(banks[b].mark_seen, "page mark not shown to a bank");
  foreach (banks[b]) check(banks[b].dirty.size() == 0, "dirty line not flushed");
  check(bias_of(page) == 0, "table not written to host bias");
  banks[0].lookups.push_back('{line_of(page, 0), 7'd5});
  wait_lookup(0, 5);
  check(banks[0].answer_device[5] == 0, "lookup after flip not host bias");
  check_memory();
endtask

// a host request to a device-bias page parks and starts a host flip; other pages pass,
// and the parked write lands on the line after the flush wrote it back
task test_host_flip_parking();
  longint page = 6;
  longint other = 7;
  line_t line = line_of(page, 9);
  line_t other_line = line_of(other, 2);
  line_data_t value = pattern();
  line_data_t dirty_value = pattern();
  line_mask_t mask = random_mask();
  int write_tag;
  int read_tag;
  int other_tag;
  line_data_t read_expected;
  set_bias(page, 1);
  preload(line, pattern());
  preload(other_line, pattern());
  banks[bank_of(line)].dirty[line] = dirty_value;
  banks[bank_of(line)].expected_has[line] = 1;
  foreach (banks[b]) banks[b].op_ready_percent = 15;
  write_tag = host.send(HREQ_WR, line, value, mask);
  wait_cycles(12);
  other_tag = host.send(HREQ_RD, other_line);
  read_tag  = host.send(HREQ_RD, line);
  wait_answered(read_tag);
  wait_answered(other_tag);
  expected.write(line, dirty_value, '1, 0);
  expected.write(line, value, mask, 0);
  read_expected = expected.read(line);
  check(host.rsp_cycle[other_tag] < host.rsp_cycle[write_tag],
        "request to a host-bias page waited for another page's flip");
  check(host.rsp_cycle[write_tag] > banks[0].mark_clear_cycle && banks[0].mark_clear_cycle > 0,
        "parked write answered before the flip ended");
  check(host.rsp_cycle[write_tag] <= host.rsp_cycle[read_tag], "same-line order broken");
  check(host.read_data[other_tag] == expected.read(other_line), "other page read wrong");
  check(host.read_data[read_tag] == read_expected, "parked read did not see the parked write");
  wait_quiet();
  check_flush(page, OP_SRC_FLIP_HOST);
  check(bias_of(page) == 0, "host flip did not write host bias");
  check(flip_done_count == 0, "host flip raised the software done");
  check_memory();
endtask

// flip to device bias: flush, BiasAcquire, recall write served as host bias, BiasGrant,
// table write, BiasGrantAck
task test_flip_to_device();
  longint page = 8;
  line_t line = line_of(page, 12);
  line_data_t value = pattern();
  line_mask_t mask = random_mask();
  int tag;
  int waited = 0;
  preload(line, pattern());
  flip(page, 1);
  while (host.acquire_lines.size() == 0 && waited < 5000) begin
    wait_cycles(1);
    waited++;
  end
  check(host.acquire_lines.size() == 1, "no BiasAcquire");
  if (host.acquire_lines.size() != 0)
    check(host.acquire_lines[0] == line_of(page, 0), "BiasAcquire names the wrong line");
  check_flush(page, OP_SRC_FLIP_SW);
  tag = host.send(HREQ_WR, line, value, mask);
  expected.write(line, value, mask, 0);
  wait_answered(tag);
  check(host.grant_acks == 0 && flip_done_count == 0, "flip ended before BiasGrant");
  check(bias_of(page) == 0, "table written before BiasGrant");
  host.grant_now = 1;
  wait_flip_done(1);
  for (int i = 0; i < 100 && host.grant_acks == 0; i++) wait_cycles(1);
  check(host.grant_acks == 1, "no BiasGrantAck");
  check(bias_of(page) == 1, "table not written to device bias");
  banks[0].lookups.push_back('{line_of(page, 0), 7'd9});
  wait_lookup(0, 9);
  check(banks[0].answer_device[9] == 1, "lookup after flip not device bias");
  wait_quiet();
  check_memory();
endtask

// a flip to the bias the page has completes at once
task test_flip_same_bias();
  longint page = 9;
  longint device_page = 10;
  set_bias(device_page, 1);
  flip(page, 0);
  wait_flip_done(1, 200);
  flip(device_page, 1);
  wait_flip_done(2, 200);
  wait_quiet();
  foreach (banks[b]) check(banks[b].ops_seen.size() == 0, "same-bias flip flushed lines");
  check(host.acquire_lines.size() == 0, "same-bias flip sent BiasAcquire");
  check(count_writes(table_line(page)) == 0, "same-bias flip wrote the table");
  check(bias_of(page) == 0 && bias_of(device_page) == 1, "table changed");
endtask

// a host read of a device-bias page with a dirty line, against a software flip of the page
// to the device bias it has, from 6 cycles before the flip to 6 after: the read is answered
// only after a host-triggered flush has written the dirty line back
task test_host_read_same_bias_flip();
  int tag;
  line_t line;
  line_data_t dirty_value;
  auto_grant = 1;
  for (int round = 0; round < 13; round++) begin
    set_bias(30 + round, 1);
  end
  for (int round = 0; round < 13; round++) begin
    longint page = 30 + round;
    int offset = round - 6;
    line = line_of(page, 5);
    preload(line, pattern());
    dirty_value = pattern();
    banks[bank_of(line)].dirty[line] = dirty_value;
    banks[bank_of(line)].expected_has[line] = 1;
    fork
      begin
        if (offset > 0) wait_cycles(offset);
        flip(page, 1);
      end
      begin
        if (offset < 0) wait_cycles(-offset);
        tag = host.send(HREQ_RD, line);
      end
    join
    wait_answered(tag);
    wait_flip_done(round + 1);
    check(host.read_data[tag] == dirty_value,
          $sformatf("read %0d cycles from the flip missed the dirty line", offset));
    wait_quiet();
  end
endtask

// commands outside the window or while busy are refused
task test_flip_refused();
  longint page = 11;
  regs.flip_page = PAGE_W'(DEV_BASE - 1);
  regs.flip_target = 0;
  regs.flip_go = 1;
  @(negedge tb.clk);
  regs.flip_go = 0;
  wait_cycles(3);
  check(flip_refused_count == 1, "flip outside the window not refused");
  flip(page, 1);
  wait_cycles(3);
  flip(page + 1, 0);
  wait_cycles(3);
  check(flip_refused_count == 2, "flip while busy not refused");
  auto_grant = 1;
  wait_flip_done(1);
  wait_quiet();
  check(bias_of(page) == 1, "first flip did not complete");
  check(flip_done_count == 1, "refused flip ran");
endtask

// bias cache: a miss reads the table line, a hit reads nothing
task test_table_miss();
  longint page = 20;
  int reads_before;
  set_bias(page, 1);
  set_bias(page + 1, 0);
  banks[0].lookups.push_back('{line_of(page, 0), 7'd1});
  wait_lookup(0, 1);
  check(banks[0].answer_device[1] == 1, "device-bias page answered host");
  check(count_reads(table_line(page)) == 1, "miss did not read the table line");
  banks[0].lookups.push_back('{line_of(page + 1, 0), 7'd2});
  wait_lookup(0, 2);
  check(banks[0].answer_device[2] == 0, "host-bias page answered device");
  check(count_reads(table_line(page)) == 1, "hit read the table");
  check(miss_count == 1 && hit_count == 1, "hit and miss counts wrong");
  // five entries of one set: every answer still right
  for (int i = 0; i < 5; i++) begin
    longint p = 100 + i * 256 * 64;
    set_bias(p, i[0]);
    banks[0].lookups.push_back('{line_of(p, 0), 7'(10 + i)});
  end
  for (int i = 0; i < 5; i++) begin
    wait_lookup(0, 10 + i);
    check(banks[0].answer_device[10+i] == i[0], "answer wrong in a full set");
  end
  banks[0].lookups.push_back('{line_of(100, 0), 7'd20});
  wait_lookup(0, 20);
  check(banks[0].answer_device[20] == 0, "answer wrong after replacement");
  // emptied by a base write
  reads_before = count_reads(table_line(page));
  regs.config_write = 1;
  @(negedge tb.clk);
  regs.config_write = 0;
  banks[0].lookups.push_back('{line_of(page, 0), 7'd21});
  wait_lookup(0, 21);
  check(count_reads(table_line(page)) == reads_before + 1, "base write did not empty the cache");
endtask

// A table read error: logged, device misses see host bias. A host request to the page
// flips it to host bias first, because the device may hold lines it read directly. The flip's
// update fails too, so the flip ends with the page flushed, and the host request is served.
task test_table_error();
  longint page = 30;
  line_t line = line_of(page, 1);
  int tag;
  int decode_before = count_errors(ERR_DECODE);
  set_bias(page, 1);
  preload(line, pattern());
  slave.read_resp[table_line(page)] = 2'b10;
  banks[0].lookups.push_back('{line_of(page, 0), 7'd3});
  wait_lookup(0, 3);
  check(banks[0].answer_device[3] == 0, "table error not answered as host bias");
  tag = host.send(HREQ_RD, line);
  wait_answered(tag);
  check(host.read_data[tag] == expected.read(line), "host request not served from memory");
  wait_quiet();
  check_flush(page, OP_SRC_FLIP_HOST);
  check(count_errors(ERR_BIAS_TABLE) >= 4, $sformatf(
        "%0d table errors logged, expected at least the bank's, the host's, the check's and the update's",
        count_errors(ERR_BIAS_TABLE)));
  check(count_errors(ERR_DECODE) == decode_before, "a table read error also logged as ERR_DECODE");

  // the flushed page stays in host bias while its table cannot be read
  foreach (banks[b]) banks[b].ops_seen.delete();
  banks[0].lookups.push_back('{line_of(page, 2), 7'd4});
  wait_lookup(0, 4);
  check(banks[0].answer_device[4] == 0, "failed page answered device bias");
  tag = host.send(HREQ_RD, line);
  wait_answered(tag);
  wait_quiet();
  foreach (banks[b]) check(banks[b].ops_seen.size() == 0, "flushed failed page flipped again");

  // once the table reads well, a device-bias answer still leaves bank misses in host bias
  slave.read_resp.delete(table_line(page));
  banks[0].lookups.push_back('{line_of(page, 3), 7'd5});
  wait_lookup(0, 5);
  check(banks[0].answer_device[5] == 0, "failed page left host bias on a good table read");
endtask

// five failed pages: four are held in host bias, and the fifth waits, reading its table line
// again, until the read succeeds
task test_failed_pages_full();
  for (int i = 0; i < 5; i++) begin
    longint page = 50 + i * 512;
    set_bias(page, 1);
    slave.read_resp[table_line(page)] = 2'b10;
    banks[0].lookups.push_back('{line_of(page, 0), 7'(30 + i)});
  end
  for (int i = 0; i < 4; i++) begin
    wait_lookup(0, 30 + i);
    check(banks[0].answer_device[30+i] == 0, "failed page answered device bias");
  end
  wait_cycles(400);
  check(!banks[0].answered.exists(34), "fifth failed page answered while four are held");
  check(count_errors(ERR_BIAS_TABLE) > 5, "fifth page's table read not retried");
  slave.read_resp.delete(table_line(50 + 4 * 512));
  wait_lookup(0, 34);
  check(banks[0].answer_device[34] == 1, "fifth page not answered device bias after a good read");
endtask

// master error responses and poison
task test_master_errors();
  line_t fill_line = line_of(40, 0);
  line_t read_line = line_of(40, 1);
  line_t poison_line = line_of(40, 2);
  line_t victim_line = line_of(40, 3);
  line_t write_line = line_of(40, 4);
  line_t poison_write = line_of(40, 5);
  int fb = bank_of(fill_line);
  int vb = bank_of(victim_line);
  int pb = bank_of(poison_write);
  int read_tag;
  int poison_tag;
  int write_tag;
  int victim;
  int poisoned_victim;
  int decode_before;
  preload(fill_line, pattern());
  preload(read_line, pattern());
  preload(poison_line, pattern());
  slave.read_resp[offset_of(fill_line)] = 2'b10;
  slave.read_resp[offset_of(read_line)] = 2'b11;
  slave.read_poison[offset_of(poison_line)] = 1;
  slave.write_resp[offset_of(victim_line)] = 2'b10;
  slave.write_resp[offset_of(write_line)] = 2'b11;
  banks[fb].reads.push_back('{fill_line, 7'd3});
  wait_fill(fb, 3);
  check(banks[fb].fill_poison[3], "fill with SLVERR not poisoned");
  read_tag = host.send(HREQ_RD, read_line);
  wait_answered(read_tag);
  check(host.read_poison[read_tag], "HostRd with DECERR not poisoned");
  wait_cycles(4);
  decode_before = count_errors(ERR_DECODE);
  check(decode_before == 2, "read error responses not logged");
  poison_tag = host.send(HREQ_RD, poison_line);
  wait_answered(poison_tag);
  check(host.read_poison[poison_tag], "ruser poison not carried to HostRdData");
  check(host.read_data[poison_tag] == expected.read(poison_line), "poisoned read data changed");
  victim = banks[vb].write_victim(victim_line, pattern(), 0);
  wait_victim(vb, victim);
  check(!banks[vb].victim_cancelled[victim], "victim with SLVERR reported cancelled");
  write_tag = host.send(HREQ_WR, write_line, pattern(), '1);
  wait_answered(write_tag);
  poisoned_victim = banks[pb].write_victim(poison_write, pattern(), 1);
  wait_victim(pb, poisoned_victim);
  wait_quiet();
  check(count_errors(ERR_DECODE) == 4, "write error responses not logged");
  check(slave.memory.poisoned(offset_of(poison_write)), "victim poison not on wuser");
endtask

// host requests outside the device window
task test_outside_window();
  line_t below = line_t'((DEV_BASE - 1) * LINES_PER_PAGE + 3);
  line_t above = line_t'((DEV_BASE + DEV_PAGES) * LINES_PER_PAGE);
  line_t last_line;
  int read_tag;
  int write_tag;
  int last_tag;
  read_tag  = host.send(HREQ_RD, below);
  write_tag = host.send(HREQ_WR, above, pattern(), '1);
  wait_answered(read_tag);
  wait_answered(write_tag);
  check(host.read_poison[read_tag], "HostRd outside the window not poisoned");
  check(host.rsp_op[write_tag] == DRSP_HOST_WR_ACK, "HostWr outside the window not acked");
  wait_quiet();
  check(slave.read_log.size() == 0 && slave.write_log.size() == 0,
        "request outside the window reached device memory");
  check(count_errors(ERR_PROTOCOL) == 2, "protocol errors not logged");
  // the register block ends a longer window at 64 GiB of device memory
  regs.dev_window.limit = PAGE_W'(DEV_BASE + (64'd1 << DEV_PAGE_W));
  wait_cycles(2);
  last_line = line_t'((DEV_BASE + (64'd1 << DEV_PAGE_W) - 1) * LINES_PER_PAGE);
  preload(last_line, pattern());
  read_tag = host.send(HREQ_RD, line_t'((DEV_BASE + (64'd1 << DEV_PAGE_W)) * LINES_PER_PAGE));
  last_tag = host.send(HREQ_RD, last_line);
  wait_answered(read_tag);
  wait_answered(last_tag);
  check(host.read_poison[read_tag], "HostRd beyond 64 GiB not poisoned");
  check(!host.read_poison[last_tag] && host.read_data[last_tag] == expected.read(last_line),
        "HostRd to the last page of device memory not served");
  check(count_errors(ERR_PROTOCOL) == 3, "protocol error beyond 64 GiB not logged");
endtask

// host reads and writes, victim writes, fills and flips of both kinds, all at once
task test_random();
  localparam int HOST_PAGES = 6;
  localparam int VICTIM_PAGES = 4;
  localparam int FLIP_PAGES = 4;
  localparam int STEPS = 600;
  longint host_page[HOST_PAGES];
  longint victim_page[VICTIM_PAGES];
  longint flip_page[FLIP_PAGES];
  bit flip_state[FLIP_PAGES];
  int flips_started = 0;
  int reads[$];
  line_data_t read_expected[int];
  int fills = 0;
  typedef struct {
    int bank;
    int mshr;
    line_t line;
  } fill_t;
  fill_t fill_list[$];
  line_data_t fill_expected[$];
  bit pending_flip = 0;
  int flip_target_index = 0;

  slave.min_delay = 1;
  slave.max_delay = 60;
  auto_grant = 1;
  for (int i = 0; i < HOST_PAGES; i++) begin
    host_page[i] = 50 + i;
    set_bias(host_page[i], i % 2);
    // lines the flush of a device-bias page writes back come before any host request
    if (i % 2) begin
      for (int k = 0; k < 4; k++) begin
        line_t line = line_of(host_page[i], k * 7);
        line_data_t value = pattern();
        banks[bank_of(line)].dirty[line] = value;
        banks[bank_of(line)].expected_has[line] = 1;
        expected.write(line, value, '1, 0);
      end
    end
  end
  for (int i = 0; i < VICTIM_PAGES; i++) victim_page[i] = 60 + i;
  for (int i = 0; i < FLIP_PAGES; i++) begin
    flip_page[i]  = 70 + i;
    flip_state[i] = 0;
  end

  for (int step = 0; step < STEPS; step++) begin
    int choice = $urandom_range(99);
    if (choice < 35 && host.free_tag() >= 0 && host.requests.size() < 4) begin
      line_t line = line_of(host_page[$urandom_range(HOST_PAGES-1)], $urandom_range(7));
      if ($urandom_range(1)) begin
        line_data_t value = pattern();
        line_mask_t mask = $urandom_range(9) == 0 ? '0 : random_mask();
        void'(host.send(HREQ_WR, line, value, mask));
        expected.write(line, value, mask, 0);
      end else begin
        int tag = host.send(HREQ_RD, line);
        reads.push_back(tag);
        read_expected[tag] = expected.read(line);
      end
    end else if (choice < 60) begin
      line_t line = line_of(victim_page[$urandom_range(VICTIM_PAGES-1)], $urandom_range(15));
      int b = bank_of(line);
      bit busy_line = 0;
      for (int v = 0; v < VICTIMS_PER_BANK; v++)
      if (banks[b].victim_busy[v] && banks[b].victim_line[v] == line) busy_line = 1;
      // a line with a miss outstanding is not in the cache, so it has no victim
      foreach (fill_list[i])
      if (fill_list[i].line == line && banks[b].fill_beats[fill_list[i].mshr] != 2) busy_line = 1;
      if (!busy_line && banks[b].free_victim() >= 0)
        void'(banks[b].write_victim(line, pattern(), 0));
    end else if (choice < 75) begin
      line_t line = line_of(victim_page[$urandom_range(VICTIM_PAGES-1)], $urandom_range(15));
      int b = bank_of(line);
      // a miss waits for the victim write of its line in the bank, so only idle lines
      bit busy_line = 0;
      for (int v = 0; v < VICTIMS_PER_BANK; v++)
      if (banks[b].victim_busy[v] && banks[b].victim_line[v] == line) busy_line = 1;
      if (!busy_line && banks[b].reads.size() < 2 && fills < 120) begin
        fill_t item;
        item.bank = b;
        item.mshr = fills;
        item.line = line;
        banks[b].fill_beats.delete(item.mshr);
        banks[b].reads.push_back('{line, 7'(item.mshr)});
        fill_list.push_back(item);
        fill_expected.push_back(expected.read(line));
        fills++;
      end
    end else if (choice < 80 && !regs.flip_busy) begin
      int f = $urandom_range(FLIP_PAGES - 1);
      flip_state[f] = !flip_state[f];
      flip(flip_page[f], flip_state[f]);
      flips_started++;
    end
    wait_cycles($urandom_range(3));
  end
  wait_quiet(40000);
  foreach (reads[i]) begin
    check(host.answered(reads[i]), "random read not answered");
    check(host.read_data[reads[i]] == read_expected[reads[i]], $sformatf(
          "random HostRd tag %0d wrong data", reads[i]));
  end
  foreach (fill_list[i]) begin
    check(banks[fill_list[i].bank].fill_beats[fill_list[i].mshr] == 2, "fill missing");
    check(banks[fill_list[i].bank].fill_data[fill_list[i].mshr] == fill_expected[i], $sformatf(
          "fill of line %0h wrong data", fill_list[i].line));
  end
  for (int i = 0; i < HOST_PAGES; i++) begin
    check(bias_of(host_page[i]) == 0, "host access left a device-bias page");
  end
  for (int i = 0; i < FLIP_PAGES; i++) begin
    check(bias_of(flip_page[i]) == flip_state[i], "table bit differs after software flips");
  end
  check(flip_done_count == flips_started, "software flips lost");
  check_memory();
endtask

// reset in mid-traffic drops everything in flight; a request in the first cycle after
// reset is served
task test_reset_mid_traffic();
  line_t line = line_of(90, 5);
  int tag;
  bit quiet = 1;
  set_bias(91, 1);
  for (int i = 0; i < 6; i++) begin
    line_t victim_line = line_of(92, i);
    void'(banks[bank_of(victim_line)].write_victim(victim_line, pattern(), 0));
    void'(host.send(HREQ_WR, line_of(90, i), pattern(), random_mask()));
  end
  void'(host.send(HREQ_RD, line_of(91, 0)));
  flip(93, 1);
  wait_cycles(25);
  tb.rst_n = 0;
  for (int i = 0; i < 4; i++) begin
    @(negedge tb.clk);
    #1;
    quiet &= !tb.awvalid && !tb.wvalid && !tb.arvalid && !host.host.rsp_valid &&
        !host.host.rdata_valid && !host.host.acquire_valid && regs.flip_active == 0;
  end
  check(quiet, "outputs active during reset");
  slave.reset();
  slave.memory.clear();
  expected.clear();
  host.reset();
  foreach (banks[b]) banks[b].reset();
  errors.delete();
  preload(line, pattern());
  tag = host.send(HREQ_RD, line);
  tb.rst_n = 1;
  wait_answered(tag);
  check(host.read_data[tag] == expected.read(line), "first request after reset wrong data");
  wait_quiet();
  check(errors.size() == 0, "errors after reset");
  check_memory();
endtask

// flip time with every line dirty, banks that take a line operation every cycle and a
// device memory of fixed 40-cycle latency; the bank stand-ins leave out the arbitration
// share, so this checks the units' part of T_flip, not the whole bound
task test_flip_time();
  localparam int LATENCY = 40;
  longint page = 95;
  longint start;
  int per_bank = (LINES_PER_PAGE + banks_count - 1) / banks_count;
  int rounds = (LINES_PER_PAGE + 8 * banks_count - 1) / (8 * banks_count) + 1;
  int issue = 8 * banks_count > 16 ? 8 * banks_count : 16;
  int bound = (LATENCY + 16) + 4 * per_bank + 16 + rounds * (LATENCY + issue + 8) + (LATENCY + 8);
  int measured;
  slave.ready_percent = 100;
  slave.min_delay = LATENCY;
  slave.max_delay = LATENCY;
  host.data_ready_percent = 100;
  host.rsp_ready_percent = 100;
  set_bias(page, 1);
  foreach (banks[b]) banks[b].op_ready_percent = 100;
  for (int i = 0; i < LINES_PER_PAGE; i++) begin
    line_t line = line_of(page, i);
    banks[bank_of(line)].dirty[line] = pattern();
  end
  start = banks[0].cycle;
  flip(page, 0);
  wait_flip_done(1);
  wait_cycles(2);
  check(banks[0].mark_clear_cycle > start, "mark not cleared");
  measured = int'(banks[0].mark_clear_cycle - start);
  $display("figure: flip to host bias, %0d banks, all lines dirty: %0d cycles, T_flip %0d",
           banks_count, measured, bound);
  check(measured <= bound, "flip took longer than T_flip");
  wait_quiet();
  check(bias_of(page) == 0, "table not written");
  check_memory();
endtask

// a software flip to device bias waits for BiasGrant while host requests to other
// device-bias pages start host flips and finish, and the recall write to its page is served
task test_flip_contexts();
  longint page = 100;
  longint first = 101;
  longint second = 102;
  line_t recall = line_of(page, 3);
  line_t first_line = line_of(first, 1);
  line_t second_line = line_of(second, 2);
  line_data_t value = pattern();
  line_mask_t mask = random_mask();
  int recall_tag;
  int first_tag;
  int second_tag;
  int waited = 0;
  set_bias(first, 1);
  set_bias(second, 1);
  preload(recall, pattern());
  preload(first_line, pattern());
  preload(second_line, pattern());
  flip(page, 1);
  while (host.acquire_lines.size() == 0 && waited < 5000) begin
    wait_cycles(1);
    waited++;
  end
  check(host.acquire_lines.size() == 1, "no BiasAcquire");
  first_tag  = host.send(HREQ_RD, first_line);
  second_tag = host.send(HREQ_WR, second_line, value, mask);
  expected.write(second_line, value, mask, 0);
  recall_tag = host.send(HREQ_WR, recall, value, mask);
  expected.write(recall, value, mask, 0);
  wait_answered(first_tag);
  wait_answered(second_tag);
  wait_answered(recall_tag);
  check(host.read_data[first_tag] == expected.read(first_line), "first page read wrong");
  check(flip_done_count == 0 && regs.flip_busy, "software flip ended before BiasGrant");
  check(bias_of(first) == 0 && bias_of(second) == 0, "host flips did not finish");
  host.grant_now = 1;
  wait_flip_done(1);
  wait_quiet();
  check(bias_of(page) == 1, "software flip did not write device bias");
  check_memory();
endtask

// a poisoned host write marks the line through wuser
task test_host_write_poison();
  line_t line = line_of(110, 6);
  int tag;
  preload(line, pattern());
  tag = host.send(HREQ_WR, line, pattern(), '1, 1);
  wait_answered(tag);
  wait_quiet();
  check(slave.memory.poisoned(offset_of(line)), "HostWr poison not on wuser");
  tag = host.send(HREQ_RD, line);
  wait_answered(tag);
  check(host.read_poison[tag], "poisoned line read back without poison");
endtask

// host requests to sixteen device-bias pages under slow flushes, each sent 200 cycles after the
// one before so that it has parked first, and at most one for each host slot outstanding: the
// host context flips the pages in the order their requests began to wait
task test_host_flip_order();
  localparam int unsigned PAGES = 16;
  localparam int unsigned GAP = 200;
  longint first_page = 300;
  int tags[PAGES];
  bit done[PAGES];
  longint flipped[$];
  bit seen[longint];
  int sent = 0;
  int answers = 0;
  int since_send = GAP;
  int waited = 0;
  for (int i = 0; i < PAGES; i++) begin
    set_bias(first_page + i, 1);
    preload(line_of(first_page + i, 0), pattern());
  end
  foreach (banks[b]) banks[b].op_ready_percent = 20;

  // answers are taken before the next send, which may reuse their tags
  while (answers < PAGES && waited < 400000) begin
    for (int i = 0; i < sent; i++) begin
      if (!done[i] && host.answered(tags[i])) begin
        done[i] = 1;
        answers++;
        check(host.read_data[tags[i]] == expected.read(line_of(first_page + i, 0)),
              $sformatf("read of page %0d wrong", first_page + i));
      end
    end
    if (sent < PAGES && sent - answers < HOST_SLOTS && since_send >= GAP) begin
      tags[sent] = host.send(HREQ_RD, line_of(first_page + sent, 0));
      sent++;
      since_send = 0;
    end
    wait_cycles(1);
    since_send++;
    waited++;
  end
  check(answers == PAGES, $sformatf("%0d of %0d host requests answered", answers, PAGES));
  wait_quiet();

  foreach (banks[0].ops_seen[i]) begin
    longint page = longint'(banks[0].ops_seen[i].line / LINES_PER_PAGE) - longint'(DEV_BASE);
    if (!seen.exists(page)) begin
      seen[page] = 1;
      flipped.push_back(page);
    end
  end
  check(flipped.size() == PAGES, $sformatf("%0d pages flipped, expected %0d", flipped.size(),
                                           PAGES));
  foreach (flipped[i]) begin
    check(flipped[i] == first_page + i, $sformatf(
          "flip %0d was of page %0d, expected page %0d", i, flipped[i], first_page + i));
  end
endtask
