int failures_at_start;

task automatic tick(int count = 1);
  repeat (count) @(posedge clk);
endtask

function automatic bit models_idle();
  bit idle;
  idle = (expect_req.size() == 0) && (expect_wb_line.size() == 0) &&
        (expect_answer.size() == 0) && (expect_snoop_line.size() == 0) &&
        (home_rsp_q.size() == 0) && (home_snp_q.size() == 0) && (home_data_q.size() == 0) &&
        (snoop_id_busy == '0) && (bank_lreq_valid == '0) && (bank_ans_valid == '0);
  for (int b = 0; b < BANKS; b++) begin
    idle &= (lreq_todo[b].size() == 0) && (answer_jobs[b].size() == 0) &&
          (expect_rsp[b].size() == 0) && (expect_bank_data[b].size() == 0) &&
          (expect_snoop[b].size() == 0);
  end
  return idle;
endfunction

task automatic drain(string what);
  int waited;
  waited = 0;
  while (!models_idle() && waited < TIMEOUT) begin
    tick();
    waited++;
  end
  check(models_idle(), {"traffic did not drain: ", what});
  tick(8);
endtask

task automatic reset_all();
  rst_n      <= 1'b0;
  sweep_done <= 1'b0;
  tick(2);
  credit_hold      = 1'b0;
  credit_gap       = 0;
  home_auto_credit = 1'b1;
  lreq_rate        = 100;
  snp_ready_rate   = 100;
  bank_stall       = '0;
  bank_hold        = '0;
  answer_delay     = 2;
  answer_policy    = ANSWER_RANDOM;
  expect_req.delete();
  expect_wb_line.delete();
  expect_answer.delete();
  expect_snoop_line.delete();
  home_rsp_q.delete();
  home_snp_q.delete();
  home_data_q.delete();
  req_log.delete();
  answer_log.delete();
  beat_log.delete();
  snp_credit_log.delete();
  error_log.delete();
  for (int b = 0; b < BANKS; b++) begin
    lreq_todo[b].delete();
    answer_jobs[b].delete();
    expect_rsp[b].delete();
    expect_bank_data[b].delete();
    expect_snoop[b].delete();
  end
  ack_arrived           = 1'b0;
  ack_cycle             = 0;
  early_credits         = 1'b0;
  early_owed            = 0;
  home_active           = 1'b0;
  home_rsp_credits      = 0;
  home_snp_credits      = 0;
  home_data_credits     = 0;
  snoop_id_busy         = '0;
  req_owed              = 0;
  snprsp_owed           = 0;
  data_owed             = 0;
  device_req_credits    = 0;
  device_snprsp_credits = 0;
  device_data_credits   = 0;
  link_resets           = 0;
  rsp_credits_seen      = 0;
  data_credits_seen     = 0;
  snp_credits_seen      = 0;
  bank_deliveries       = 0;
  snoops_answered       = 0;
  tick(3);
  rst_n <= 1'b1;
  tick();
endtask

task automatic send_ack();
  home_rsp_item_t item;
  item.rsp            = '0;
  item.rsp.op         = HRSP_LINK_RESET_ACK;
  item.force_send     = 1'b1;
  item.protocol_error = 1'b0;
  home_rsp_q.push_back(item);
endtask

task automatic bring_up(bit wait_credits);
  int waited;
  tick(5);
  sweep_done <= 1'b1;
  waited = 0;
  while (link_resets == 0 && waited < 100) begin
    tick();
    waited++;
  end
  check(link_resets == 1, "no link reset after the sweep");
  send_ack();
  waited = 0;
  while (!link_up && waited < 100) begin
    tick();
    waited++;
  end
  check(link_up, "link did not come up");
  if (wait_credits) begin
    tick(D2H_DATA_CREDITS + 4);
  end
endtask

task automatic start_test(string name);
  test_name = name;
  failures_at_start = failures;
  reset_all();
endtask

task automatic end_test();
  if (failures == failures_at_start) begin
    tests_passed++;
    $display("PASS %s", test_name);
  end else begin
    tests_failed++;
    $display("FAIL %s (%0d checks)", test_name, failures - failures_at_start);
  end
endtask

function automatic void push_rsp(h2d_rsp_op_e op, link_tag_t tag, bit force_send,
                                 bit protocol_error);
  home_rsp_item_t item;
  item.rsp.op         = op;
  item.rsp.with_data  = $urandom_range(0, 1);
  item.rsp.tag        = tag;
  item.force_send     = force_send;
  item.protocol_error = protocol_error;
  home_rsp_q.push_back(item);
endfunction

function automatic void push_data(h2d_data_kind_e kind, link_tag_t tag, bit force_send);
  home_data_item_t item;
  item.kind       = kind;
  item.tag        = tag;
  item.beat       = $urandom_range(0, 1);
  item.poison     = $urandom_range(0, 1);
  item.data       = random_beat_data();
  item.force_send = force_send;
  home_data_q.push_back(item);
endfunction

function automatic void push_snoop(int b, bit force_send);
  home_snp_item_t item;
  item.snp        = make_snoop(b);
  item.force_send = force_send;
  home_snp_q.push_back(item);
endfunction

function automatic h2d_rsp_op_e random_rsp_op();
  h2d_rsp_op_e ops[5] = '{HRSP_GRANT_S, HRSP_GRANT_E, HRSP_GRANT_M, HRSP_RETRY, HRSP_WB_ACK};
  return ops[$urandom_range(0, 4)];
endfunction

// link reset: silence, drops, a single LinkReset, link up on the ack
task automatic test_link_reset();
  int waited;
  start_test("link_reset");
  early_credits = 1'b1;
  for (int b = 0; b < BANKS; b++) begin
    lreq_todo[b].push_back(make_lreq(b, DREQ_RD_SHARED, 0));
    lreq_todo[b].push_back(make_lreq(b, DREQ_DIRTY_EVICT, 1));
  end
  tick(5);
  push_rsp(HRSP_GRANT_S, random_tag(0), 1'b1, 1'b0);
  push_snoop(0, 1'b1);
  push_data(HDATA_GRANT, random_tag(0), 1'b1);
  tick(40);
  check(link_resets == 0 && req_log.size() == 0, "device spoke before the sweep ended");
  check(bank_deliveries == 0, "message delivered before the link reset");
  check(!link_up, "link up before the sweep");

  sweep_done <= 1'b1;
  waited = 0;
  while (link_resets == 0 && waited < 20) begin
    tick();
    waited++;
  end
  check(link_resets == 1, "no link reset after the sweep");
  check(waited <= 4, "link reset late after the sweep");
  push_rsp(HRSP_GRANT_M, random_tag(0), 1'b1, 1'b0);
  push_rsp(HRSP_WB_ACK, random_tag(0), 1'b1, 1'b0);
  push_snoop(0, 1'b1);
  push_data(HDATA_GRANT, random_tag(0), 1'b1);
  tick(D2H_DATA_CREDITS + 4);
  check(!link_up, "link up before the ack");
  check(req_log.size() == 0 && answer_log.size() == 0 && beat_log.size() == 0,
        "device sent traffic before the ack");
  check(bank_deliveries == 0 && snoops_answered == 0, "message delivered before the ack");
  check(rsp_credits_seen == 0 && snp_credits_seen == 0 && data_credits_seen == 0,
        "credit returned before link up");

  // early pulses must not count: with no credits after the ack nothing may leave
  credit_hold = 1'b1;
  send_ack();
  waited = 0;
  while (!link_up && waited < 20) begin
    tick();
    waited++;
  end
  check(link_up, "link did not come up after the ack");
  tick(30);
  check(req_log.size() == 0, "requests sent on credits handed out before the ack");
  credit_hold = 1'b0;
  drain("link reset requests");
  check(req_log.size() == 2 * BANKS, "requests held before link up were not all sent");
  check(link_resets == 1, "more than one link reset");
  check(error_log.size() == 0, "error reported for dropped messages");
  end_test();
endtask

// responses and grant data go to the bank named in the tag
task automatic test_routing_by_tag();
  int count;
  start_test("routing_by_tag");
  bring_up(1'b1);
  count = 300;
  for (int i = 0; i < count; i++) begin
    push_rsp(random_rsp_op(), random_tag($urandom_range(0, BANKS - 1)), 1'b0, 1'b0);
    push_data(HDATA_GRANT, random_tag($urandom_range(0, BANKS - 1)), 1'b0);
  end
  drain("responses and data");
  check(rsp_credits_seen == count && data_credits_seen == count,
        "one credit per delivered message expected");
  check(bank_deliveries == 2 * count, "deliveries missing");
  check(home_rsp_credits == H2D_RSP_CREDITS && home_data_credits == H2D_DATA_CREDITS,
        "home credits not all returned");
  end_test();
endtask

// snoops go to the line's bank, a stalled bank holds back only its own
task automatic test_routing_by_address();
  int per_bank[BANKS];
  int stalled_count;
  int others;
  start_test("routing_by_address");
  bring_up(1'b1);
  if (BANKS > 1) begin
    bank_stall[0] = 1'b1;
  end
  stalled_count = 0;
  others = 0;
  for (int i = 0; i < 48; i++) begin
    int b;
    b = $urandom_range(0, BANKS - 1);
    if (BANKS > 1 && b == 0) begin
      if (stalled_count == 6) b = 1;
      else stalled_count++;
    end
    if (BANKS == 1 || b != 0) others++;
    push_snoop(b, 1'b0);
  end
  if (BANKS > 1) begin
    int waited;
    waited = 0;
    while (snoops_answered < others && waited < 2000) begin
      tick();
      waited++;
    end
    check(snoops_answered == others, "snoops to free banks waited for a stalled bank");
    tick(5);
    check(expect_snoop[0].size() == stalled_count, "stalled bank's snoops not held");
    check(home_snp_credits == H2D_SNP_CREDITS - stalled_count,
          "stalled snoops must keep their credits");
    bank_stall[0] = 1'b0;
  end
  drain("snoops");
  check(snoops_answered == 48, "not every snoop answered");
  check(home_snp_credits == H2D_SNP_CREDITS, "snoop credits not all returned");
  end_test();
endtask

// nothing leaves without credits; writeback beats follow their header without a credit wait
task automatic test_credit_starvation();
  int serial;
  start_test("credit_starvation");
  credit_hold  = 1'b1;
  answer_delay = 0;
  bring_up(1'b0);
  serial = 0;
  for (int i = 0; i < 12; i++) begin
    for (int b = 0; b < BANKS; b++) begin
      lreq_todo[b].push_back(make_lreq(b, random_req_op(), serial++));
    end
  end
  for (int i = 0; i < 12; i++) begin
    push_snoop($urandom_range(0, BANKS - 1), 1'b0);
  end
  tick(100);
  check(req_log.size() == 0 && answer_log.size() == 0 && beat_log.size() == 0,
        "egress without credits");
  credit_gap  = 6;
  credit_hold = 1'b0;
  drain("starved traffic");
  // beat 0 of every line follows its header closely, beats never wait for a credit
  foreach (req_log[i]) begin
    if (op_is_writeback(req_log[i].op)) begin
      longint first_beat;
      first_beat = -1;
      foreach (beat_log[j]) begin
        if (first_beat < 0 && beat_log[j].kind == DDATA_WRITEBACK && !beat_log[j].beat &&
              beat_log[j].tag == req_log[i].tag && beat_log[j].cycle > req_log[i].cycle) begin
          first_beat = beat_log[j].cycle;
        end
      end
      check(first_beat > 0 && first_beat - req_log[i].cycle <= 12, $sformatf(
            "writeback data %0d cycles behind its header", first_beat - req_log[i].cycle));
    end
  end
  end_test();
endtask

// writeback beats: bytes 0..31 first, then 32..63, same tag and poison
task automatic test_writeback_order();
  bank_lreq_t request;
  int b;
  start_test("writeback_order");
  bring_up(1'b1);
  b = BANKS - 1;
  request = make_lreq(b, DREQ_DIRTY_EVICT, 3);
  for (int i = 0; i < LINE_BYTES; i++) begin
    request.data[8*i+:8] = 8'(i);
  end
  request.poison = 1'b1;
  lreq_todo[b].push_back(request);
  request = make_lreq(b, DREQ_WB_CLEAN, 4);
  request.poison = 1'b0;
  lreq_todo[b].push_back(request);
  drain("writebacks");
  check(beat_log.size() == 4, "four beats expected");
  if (beat_log.size() == 4) begin
    check(!beat_log[0].beat && beat_log[1].beat && !beat_log[2].beat && beat_log[3].beat,
          "beat order");
    check(beat_log[1].cycle == beat_log[0].cycle + 1, "beats of a line not adjacent");
    check(beat_log[0].kind == DDATA_WRITEBACK, "writeback beat kind");
  end
  check(req_log.size() == 2 && req_log[0].op == DREQ_DIRTY_EVICT && req_log[1].op == DREQ_WB_CLEAN,
        "writeback headers");
  end_test();
endtask

// a snoop line overtakes writeback lines queued before it
task automatic test_snoop_data_priority();
  int serial;
  longint header_cycle;
  longint snoop_beat;
  int overtaken;
  start_test("snoop_data_priority");
  answer_delay  = 0;
  answer_policy = ANSWER_DATA;
  bring_up(1'b1);
  serial = 0;
  overtaken = 0;
  // the answer lands on either beat of the line in flight
  for (int offset = 6; offset < 10; offset++) begin
    req_log.delete();
    beat_log.delete();
    answer_log.delete();
    for (int i = 0; i < 16 / BANKS; i++) begin
      for (int b = 0; b < BANKS; b++) begin
        lreq_todo[b].push_back(make_lreq(b, DREQ_DIRTY_EVICT, serial++));
      end
    end
    tick(offset);
    push_snoop(BANKS - 1, 1'b0);
    drain("priority traffic");
    check(answer_log.size() == 1, "one snoop answer expected");
    header_cycle = (answer_log.size() != 0) ? answer_log[0].cycle : 0;
    snoop_beat   = -1;
    foreach (beat_log[i]) begin
      if (beat_log[i].kind == DDATA_SNOOP && !beat_log[i].beat) snoop_beat = beat_log[i].cycle;
    end
    check(snoop_beat > header_cycle && snoop_beat <= header_cycle + 2, $sformatf(
          "snoop data %0d cycles after its answer", snoop_beat - header_cycle));
    foreach (beat_log[i]) begin
      if (beat_log[i].kind == DDATA_WRITEBACK && !beat_log[i].beat) begin
        check(!(beat_log[i].cycle > header_cycle && beat_log[i].cycle < snoop_beat),
              "writeback line started while a snoop line waited");
      end
    end
    foreach (req_log[i]) begin
      if (req_log[i].cycle < header_cycle) begin
        foreach (beat_log[j]) begin
          if (beat_log[j].kind == DDATA_WRITEBACK && beat_log[j].tag == req_log[i].tag &&
                !beat_log[j].beat && beat_log[j].cycle > snoop_beat) begin
            overtaken++;
          end
        end
      end
    end
  end
  check(overtaken != 0, "no earlier writeback line was overtaken by a snoop line");
  end_test();
endtask

// snoop credits come back only after the answer, or its last beat
task automatic test_snoop_credit_timing();
  int b;
  longint last_beat;
  start_test("snoop_credit_timing");
  bring_up(1'b1);
  b = BANKS - 1;

  answer_policy = ANSWER_PLAIN;
  answer_delay = 20;
  push_snoop(b, 1'b0);
  drain("plain answer");
  check(answer_log.size() == 1 && snp_credit_log.size() == 1, "one answer, one credit");
  if (answer_log.size() == 1 && snp_credit_log.size() == 1) begin
    check(snp_credit_log[0] > answer_log[0].cycle && snp_credit_log[0] <= answer_log[0].cycle + 3,
          "credit of a plain answer out of place");
  end

  answer_policy = ANSWER_DATA;
  push_snoop(b, 1'b0);
  drain("data answer");
  last_beat = -1;
  foreach (beat_log[i]) begin
    if (beat_log[i].kind == DDATA_SNOOP && beat_log[i].beat) last_beat = beat_log[i].cycle;
  end
  check(snp_credit_log.size() == 2, "second credit missing");
  if (snp_credit_log.size() == 2) begin
    check(snp_credit_log[1] > last_beat && snp_credit_log[1] <= last_beat + 3,
          "credit of a data answer before its last beat or late");
  end

  // a held snoop keeps its credit
  answer_delay = 0;
  bank_hold[b] = 1'b1;
  push_snoop(b, 1'b0);
  tick(150);
  check(snp_credit_log.size() == 2 && answer_log.size() == 2, "held snoop returned a credit");
  bank_hold[b] = 1'b0;
  drain("held snoop");
  check(snp_credit_log.size() == 3, "held snoop credit missing after its answer");

  // all fifteen held
  bank_hold = '1;
  for (int i = 0; i < H2D_SNP_CREDITS + 1; i++) begin
    push_snoop($urandom_range(0, BANKS - 1), 1'b0);
  end
  tick(200);
  check(home_snp_credits == 0, "home should have spent every snoop credit");
  check(home_snp_q.size() == 1, "sixteenth snoop must wait for a credit");
  check(snp_credit_log.size() == 3, "credit returned for an unanswered snoop");
  bank_hold = '0;
  drain("fifteen snoops");
  check(snp_credit_log.size() == 3 + H2D_SNP_CREDITS + 1, "credits after release");
  check(home_snp_credits == H2D_SNP_CREDITS, "snoop credits not all back");
  end_test();
endtask

// messages the h build never uses are dropped and reported
task automatic test_protocol_errors();
  int expected;
  link_tag_t bad_tag;
  start_test("protocol_errors");
  bring_up(1'b1);
  expected = 0;

  push_data(HDATA_HOST_WR, random_tag(0), 1'b0);
  expected++;
  tick(10);
  push_rsp(HRSP_BIAS_GRANT, random_tag(0), 1'b0, 1'b1);
  expected++;
  tick(10);
  push_rsp(h2d_rsp_op_e'(4'd9), random_tag(0), 1'b0, 1'b1);
  expected++;
  tick(10);
  home_rsp_q.push_back('{'{HRSP_LINK_RESET_ACK, 1'b0, '0}, 1'b1, 1'b1});
  expected++;
  tick(10);
  // two channels in one cycle
  push_rsp(HRSP_BIAS_GRANT, random_tag(0), 1'b0, 1'b1);
  push_data(HDATA_HOST_WR, random_tag(0), 1'b0);
  expected += 2;
  if (BANKS < MAX_BANKS) begin
    bad_tag = random_tag(0);
    bad_tag.bank = BANK_IDX_W'(BANKS);
    tick(10);
    push_rsp(HRSP_GRANT_S, bad_tag, 1'b0, 1'b1);
    push_data(HDATA_GRANT, bad_tag, 1'b0);
    expected += 2;
  end
  drain("bad messages");
  check(error_log.size() == expected, $sformatf(
        "%0d errors reported, %0d expected", error_log.size(), expected));
  foreach (error_log[i]) begin
    check(error_log[i].kind == ERR_PROTOCOL, "error kind");
  end
  check(bank_deliveries == 0, "bad message delivered to a bank");
  check(home_rsp_credits == H2D_RSP_CREDITS && home_data_credits == H2D_DATA_CREDITS,
        "credits of dropped messages not returned");
  check(link_up, "link went down");
  end_test();
endtask

// reset in mid-traffic, then the link comes up again and works
task automatic test_reset_in_traffic();
  int serial;
  start_test("reset_in_traffic");
  bring_up(1'b1);
  serial = 0;
  for (int i = 0; i < 20; i++) begin
    for (int b = 0; b < BANKS; b++) begin
      lreq_todo[b].push_back(make_lreq(b, random_req_op(), serial++));
    end
    push_snoop($urandom_range(0, BANKS - 1), 1'b0);
    push_rsp(random_rsp_op(), random_tag($urandom_range(0, BANKS - 1)), 1'b0, 1'b0);
  end
  tick(25);
  check(req_log.size() != 0 && link_up, "traffic was not running before the reset");
  reset_all();
  for (int i = 0; i < 3; i++) begin
    check(!link_up && !d2h_req_valid && !d2h_snprsp_valid && !d2h_data_valid,
          "outputs active right after reset");
    check(!h2d_rsp_credit && !h2d_snp_credit && !h2d_data_credit, "credits right after reset");
    check(bank_lreq_ready == '0 && bank_rsp_valid == '0 && bank_snp_valid == '0,
          "bank side active right after reset");
    tick();
  end
  bring_up(1'b1);
  for (int i = 0; i < 10; i++) begin
    for (int b = 0; b < BANKS; b++) begin
      lreq_todo[b].push_back(make_lreq(b, random_req_op(), serial++));
    end
    push_snoop($urandom_range(0, BANKS - 1), 1'b0);
    push_rsp(random_rsp_op(), random_tag($urandom_range(0, BANKS - 1)), 1'b0, 1'b0);
  end
  drain("after reset");
  check(link_resets == 1, "one link reset after the second reset");
  end_test();
endtask

// one request a cycle when credits flow
task automatic test_request_rate();
  longint first;
  longint last;
  int total;
  start_test("request_rate");
  bring_up(1'b1);
  total = 0;
  for (int i = 0; i < 64 / BANKS; i++) begin
    for (int b = 0; b < BANKS; b++) begin
      lreq_todo[b].push_back(make_lreq(b, DREQ_RD_SHARED, i));
      total++;
    end
  end
  drain("request stream");
  check(req_log.size() == total, "requests missing");
  if (req_log.size() == total) begin
    first = req_log[0].cycle;
    last  = req_log[total-1].cycle;
    check(last - first <= total + 1, $sformatf(
          "%0d requests took %0d cycles", total, last - first + 1));
  end
  end_test();
endtask

// everything at once with random stalls and delays
task automatic test_random_mix();
  int serial;
  start_test("random_mix");
  bring_up(1'b1);
  lreq_rate = 60;
  snp_ready_rate = 70;
  serial = 0;
  for (int round = 0; round < 6; round++) begin
    credit_gap   = $urandom_range(0, 3);
    answer_delay = $urandom_range(0, 12);
    for (int i = 0; i < 40; i++) begin
      int b;
      b = $urandom_range(0, BANKS - 1);
      lreq_todo[b].push_back(make_lreq(b, random_req_op(), serial++));
      if ($urandom_range(0, 1) == 0) push_snoop($urandom_range(0, BANKS - 1), 1'b0);
      if ($urandom_range(0, 2) == 0) begin
        push_rsp(random_rsp_op(), random_tag($urandom_range(0, BANKS - 1)), 1'b0, 1'b0);
      end
      if ($urandom_range(0, 2) == 0) begin
        push_data(HDATA_GRANT, random_tag($urandom_range(0, BANKS - 1)), 1'b0);
      end
    end
    bank_hold = BANKS'($urandom);
    tick($urandom_range(20, 120));
    bank_hold = '0;
    tick($urandom_range(0, 60));
  end
  drain("random traffic");
  check(
      home_snp_credits == H2D_SNP_CREDITS && home_rsp_credits == H2D_RSP_CREDITS &&
          home_data_credits == H2D_DATA_CREDITS,
      "home credits not all back");
  check(error_log.size() == 0, "unexpected error report");
  end_test();
endtask

initial begin
  void'($urandom(SEED));
  cycle = 0;
  failures = 0;
  tests_passed = 0;
  tests_failed = 0;
  test_name = "setup";
  rst_n = 1'b0;
  sweep_done = 1'b0;
  test_link_reset();
  test_routing_by_tag();
  test_routing_by_address();
  test_credit_starvation();
  test_writeback_order();
  test_snoop_data_priority();
  test_snoop_credit_timing();
  test_protocol_errors();
  test_reset_in_traffic();
  test_request_rate();
  test_random_mix();
  $display("host_agent: %0d passed, %0d failed", tests_passed, tests_failed);
  $finish;
end
