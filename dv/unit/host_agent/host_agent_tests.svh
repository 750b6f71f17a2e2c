int failures_at_start;

task automatic tick(int count = 1);
  repeat (count) @(posedge clk);
endtask

function automatic bit models_idle();
  bit idle;
  idle = (expect_req.size() == 0) && (expect_line.size() == 0) && (partial_line.size() == 0) &&
        (expect_answer.size() == 0) && (home_rsp_q.size() == 0) && (home_snp_q.size() == 0) &&
        (home_data_q.size() == 0) && (home_req_q.size() == 0) && (snoop_id_busy == '0) &&
        (bank_lreq_valid == '0) && (bank_ans_valid == '0) && (bank_sbeat_valid == '0) &&
        (bank_wbeat_valid == '0) && (expect_dev_req.size() == 0) &&
        (expect_dev_wdata.size() == 0) && (dev_rsp_todo.size() == 0) &&
        (expect_host_rsp.size() == 0) && (dev_rbeat_todo.size() == 0) &&
        (dev_acquire_todo.size() == 0) && !device_port.rsp_valid && !device_port.rdata_valid &&
        !device_port.acquire_valid;
  for (int b = 0; b < BANKS; b++) begin
    idle &= (lreq_todo[b].size() == 0) && (answer_jobs[b].size() == 0) &&
          (lag_answers[b].size() == 0) && (wbeat_todo[b].size() == 0) &&
          (sbeat_todo[b].size() == 0) && (expect_rsp[b].size() == 0) &&
          (expect_bank_data[b].size() == 0) && (expect_snoop[b].size() == 0);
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
  data_credit_hold = 1'b0;
  req_force        = 1'b0;
  beat_rate        = 100;
  answer_lag       = 0;
  beat_hold        = '0;
  dev_free_delay   = 3;
  credit_gap       = 0;
  home_auto_credit = 1'b1;
  lreq_rate        = 100;
  snp_ready_rate   = 100;
  bank_stall       = '0;
  bank_hold        = '0;
  answer_delay     = 2;
  answer_policy    = ANSWER_RANDOM;
  expect_req.delete();
  expect_line.delete();
  partial_line.delete();
  expect_answer.delete();
  home_req_q.delete();
  expect_dev_req.delete();
  expect_dev_wdata.delete();
  dev_free_due.delete();
  dev_rsp_todo.delete();
  expect_host_rsp.delete();
  dev_rbeat_todo.delete();
  dev_acquire_todo.delete();
  home_rsp_q.delete();
  home_snp_q.delete();
  home_data_q.delete();
  req_log.delete();
  answer_log.delete();
  beat_log.delete();
  snp_credit_log.delete();
  error_log.delete();
  errors_lost = 0;
  for (int b = 0; b < BANKS; b++) begin
    lreq_todo[b].delete();
    answer_jobs[b].delete();
    lag_answers[b].delete();
    wbeat_todo[b].delete();
    sbeat_todo[b].delete();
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
  answer_header_seen    = '0;
  answer_last_seen      = '0;
  home_req_credits      = 0;
  hrsp_owed             = 0;
  device_hrsp_credits   = 0;
  dev_entries           = 0;
  bias_grants_seen      = 0;
  dev_reqs_seen         = 0;
  dev_wdata_seen        = 0;
  host_rsps_seen        = 0;
  req_credits_seen      = 0;
  priority_violations   = 0;
  both_classes_offered  = 0;
  host_beats_when_both  = 0;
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
  item.mask       = (kind == HDATA_HOST_WR) ? 32'($urandom) : '1;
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

// nothing leaves without credits, and every line completes once credits flow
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
  check(req_log.size() == 12 * BANKS, "requests missing after starvation");
  end_test();
endtask

// d2h DATA credits alone withheld: headers flow, beats wait, snoop beats take the first credits
task automatic test_data_credit_starvation();
  int snoop_lines;
  int first_writeback;
  int last_snoop;
  start_test("data_credit_starvation");
  data_credit_hold = 1'b1;
  answer_delay     = 0;
  answer_policy    = ANSWER_DATA;
  bring_up(1'b1);
  for (int i = 0; i < 4; i++) begin
    for (int b = 0; b < BANKS; b++) begin
      lreq_todo[b].push_back(make_lreq(b, DREQ_DIRTY_EVICT, i));
    end
  end
  tick(20);
  snoop_lines = (BANKS > 1) ? 6 : 4;
  for (int i = 0; i < snoop_lines; i++) begin
    push_snoop(i % BANKS, 1'b0);
  end
  tick(100);
  check(beat_log.size() == 0, "data beat sent without a data credit");
  check(req_log.size() == 4 * BANKS, "writeback headers must not wait for data credits");
  check(answer_log.size() == snoop_lines, "snoop answers must not wait for data credits");
  check(snp_credit_log.size() == 0, "snoop credit back before the answer's data was sent");

  // one credit at a time
  credit_gap       = 3;
  data_credit_hold = 1'b0;
  drain("data starvation");
  first_writeback = -1;
  last_snoop = -1;
  foreach (beat_log[i]) begin
    if (beat_log[i].kind == DDATA_WRITEBACK && first_writeback < 0) first_writeback = i;
    if (beat_log[i].kind == DDATA_SNOOP) last_snoop = i;
  end
  check(beat_log.size() == 2 * (4 * BANKS + snoop_lines), "beats missing after starvation");
  check(last_snoop >= 0 && first_writeback > last_snoop,
        "a writeback beat took a credit while snoop data waited");
  check(priority_violations == 0, "writeback beat taken while a snoop beat was offered");
  check(snp_credit_log.size() == snoop_lines, "snoop credits not all back");
  end_test();
endtask

// writeback beats: bytes 0..31 first, then 32..63, same tag, each beat its own poison
task automatic test_writeback_order();
  lreq_job_t job;
  int b;
  start_test("writeback_order");
  bring_up(1'b1);
  b   = BANKS - 1;
  job = make_lreq(b, DREQ_DIRTY_EVICT, 3);
  for (int i = 0; i < LINE_BYTES; i++) begin
    job.data[8*i+:8] = 8'(i);
  end
  job.poison = 2'b10;
  lreq_todo[b].push_back(job);
  job = make_lreq(b, DREQ_WB_CLEAN, 4);
  job.poison = 2'b01;
  lreq_todo[b].push_back(job);
  drain("writebacks");
  check(beat_log.size() == 4, "four beats expected");
  if (beat_log.size() == 4) begin
    check(!beat_log[0].beat && beat_log[1].beat && !beat_log[2].beat && beat_log[3].beat,
          "beat order");
    check(beat_log[0].kind == DDATA_WRITEBACK, "writeback beat kind");
  end
  check(req_log.size() == 2 && req_log[0].op == DREQ_DIRTY_EVICT && req_log[1].op == DREQ_WB_CLEAN,
        "writeback headers");
  end_test();
endtask

// writeback beats before and after their header, with request credits or beats held back
task automatic test_writeback_pairing();
  int serial;
  start_test("writeback_pairing");
  bring_up(1'b1);
  serial = 0;
  // beats ahead of headers: request credits withheld by a long gap
  beat_hold = '0;
  for (int b = 0; b < BANKS; b++) begin
    for (int i = 0; i < 3; i++) lreq_todo[b].push_back(make_lreq(b, DREQ_DIRTY_EVICT, serial++));
  end
  drain("beats ahead");
  // headers ahead of beats: beats held in every bank
  beat_hold = '1;
  for (int b = 0; b < BANKS; b++) begin
    for (int i = 0; i < 3; i++) lreq_todo[b].push_back(make_lreq(b, DREQ_WB_CLEAN, serial++));
  end
  tick(60);
  check(req_log.size() == 6 * BANKS, "headers must not wait for their beats");
  beat_hold = '0;
  beat_rate = 40;
  drain("headers ahead");
  check(beat_log.size() == 12 * BANKS, "every writeback sends two beats");
  end_test();
endtask

// snoop beats go ahead of writeback beats offered before them, from any bank
task automatic test_snoop_data_priority();
  int serial;
  int overtaken;
  longint snoop_offered;
  start_test("snoop_data_priority");
  answer_delay  = 0;
  answer_policy = ANSWER_DATA;
  bring_up(1'b1);
  serial = 0;
  overtaken = 0;
  for (int round = 0; round < 4; round++) begin
    beat_log.delete();
    for (int i = 0; i < 24 / BANKS; i++) begin
      for (int b = 0; b < BANKS; b++) begin
        lreq_todo[b].push_back(make_lreq(b, DREQ_DIRTY_EVICT, serial++));
      end
    end
    tick(6 + round);
    snoop_offered = cycle;
    push_snoop(round % BANKS, 1'b0);
    if (BANKS > 1) push_snoop((round + 1) % BANKS, 1'b0);
    drain("priority traffic");
    foreach (beat_log[i]) begin
      if (beat_log[i].kind == DDATA_SNOOP) begin
        for (int j = 0; j < i; j++) begin
          if (beat_log[j].kind == DDATA_WRITEBACK && beat_log[j].cycle > snoop_offered) overtaken++;
        end
        break;
      end
    end
  end
  check(priority_violations == 0, "writeback beat taken while a snoop beat was offered");
  check(overtaken < 4 * 8, "snoop data waited behind many writeback beats");
  end_test();
endtask

// snoop credits come back only after the answer's last message
task automatic test_snoop_credit_timing();
  int b;
  longint last_beat;
  longint header;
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

  // header first, beats held back
  answer_policy = ANSWER_DATA;
  beat_hold[b]  = 1'b1;
  push_snoop(b, 1'b0);
  tick(60);
  check(answer_log.size() == 2, "header of a data answer must not wait for its beats");
  check(snp_credit_log.size() == 1, "credit back before the answer's data");
  beat_hold[b] = 1'b0;
  drain("data answer, header first");
  last_beat = -1;
  foreach (beat_log[i]) begin
    if (beat_log[i].kind == DDATA_SNOOP && beat_log[i].beat) last_beat = beat_log[i].cycle;
  end
  check(snp_credit_log.size() == 2, "second credit missing");
  if (snp_credit_log.size() == 2) begin
    check(snp_credit_log[1] > last_beat && snp_credit_log[1] <= last_beat + 3,
          "credit of a data answer before its last beat or late");
  end

  // beats first, header 30 cycles later
  answer_lag = 30;
  beat_log.delete();
  push_snoop(b, 1'b0);
  drain("data answer, beats first");
  answer_lag = 0;
  header = (answer_log.size() == 3) ? answer_log[2].cycle : 0;
  last_beat = -1;
  foreach (beat_log[i]) begin
    if (beat_log[i].kind == DDATA_SNOOP && beat_log[i].beat) last_beat = beat_log[i].cycle;
  end
  check(answer_log.size() == 3 && last_beat > 0 && last_beat < header,
        "beats were to leave before the header");
  check(snp_credit_log.size() == 3, "third credit missing");
  if (snp_credit_log.size() == 3) begin
    check(snp_credit_log[2] > header && snp_credit_log[2] <= header + 3,
          "credit of a data answer before its header or late");
  end

  // a held snoop keeps its credit until its last beat
  answer_delay = 0;
  bank_hold[b] = 1'b1;
  push_snoop(b, 1'b0);
  tick(150);
  check(snp_credit_log.size() == 3 && answer_log.size() == 3, "held snoop returned a credit");
  beat_hold[b] = 1'b1;
  bank_hold[b] = 1'b0;
  tick(40);
  check(answer_log.size() == 4, "released snoop not answered");
  check(snp_credit_log.size() == 3, "held snoop credit back before its last beat");
  beat_log.delete();
  beat_hold[b] = 1'b0;
  drain("held snoop");
  last_beat = -1;
  foreach (beat_log[i]) begin
    if (beat_log[i].kind == DDATA_SNOOP && beat_log[i].beat) last_beat = beat_log[i].cycle;
  end
  check(snp_credit_log.size() == 4, "held snoop credit missing after its last beat");
  if (snp_credit_log.size() == 4) begin
    check(snp_credit_log[3] > last_beat && snp_credit_log[3] <= last_beat + 3,
          "held snoop credit not right after its last beat");
  end
  end_test();
endtask

// eight snoop credits: eight held snoops in one bank fill the buffer, the ninth waits for a credit
task automatic test_eight_snoop_credits();
  start_test("eight_snoop_credits");
  bring_up(1'b1);
  check(H2D_SNP_CREDITS == 8, "the specification gives eight snoop credits");
  bank_hold = '1;
  for (int i = 0; i < 9; i++) begin
    push_snoop(0, 1'b0);
  end
  tick(200);
  check(home_snp_credits == 0, "home should have spent every snoop credit");
  check(home_snp_q.size() == 1, "ninth snoop must wait for a credit");
  check(snp_credit_log.size() == 0, "credit returned for an unanswered snoop");
  check(error_log.size() == 0, "eight snoops in one bank reported as an overrun");

  // all eight were taken: releasing the banks answers every one and then the ninth
  bank_hold = '0;
  drain("eight snoops");
  check(snoops_answered == 9, "held snoops not all answered");
  check(snp_credit_log.size() == 9, "credits after release");
  check(error_log.size() == 0, "snoop dropped as an overrun");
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

  // host write data is a d build message, BiasGrant always carries the all-ones tag
  if (!DEVICE_MEM) begin
    push_data(HDATA_HOST_WR, random_tag(0), 1'b0);
    expected++;
    tick(10);
  end
  push_rsp(HRSP_BIAS_GRANT, random_tag(0), 1'b0, 1'b1);
  expected++;
  tick(10);
  push_rsp(h2d_rsp_op_e'(4'd9), random_tag(0), 1'b0, 1'b1);
  expected++;
  tick(10);
  // a BiasGrant with its own tag but no BiasAcquire out
  push_rsp(HRSP_BIAS_GRANT, '1, 1'b0, 1'b1);
  expected++;
  tick(10);
  home_rsp_q.push_back('{'{HRSP_LINK_RESET_ACK, 1'b0, '0}, 1'b1, 1'b1});
  expected++;
  tick(10);
  // two channels in one cycle
  push_rsp(HRSP_BIAS_GRANT, random_tag(0), 1'b0, 1'b1);
  expected++;
  if (!DEVICE_MEM) begin
    push_data(HDATA_HOST_WR, random_tag(0), 1'b0);
    expected++;
  end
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
  check(bias_grants_seen == 0 && dev_wdata_seen == 0, "bad message delivered to device memory");
  check(home_rsp_credits == H2D_RSP_CREDITS && home_data_credits == H2D_DATA_CREDITS,
        "credits of dropped messages not returned");
  check(link_up, "link went down");
  end_test();
endtask

// stray responses and stray write data beats in the same cycles: the response errors drain
// first, so the data errors after the first find their register full, and each drop is
// reported lost
task automatic test_error_overrun();
  localparam int unsigned STRAYS = 6;
  start_test("error_overrun");
  bring_up(1'b1);
  for (int i = 0; i < STRAYS; i++) begin
    push_rsp(h2d_rsp_op_e'(4'd9), random_tag(0), 1'b0, 1'b1);
    push_data(HDATA_HOST_WR, random_tag(0), 1'b0);
  end
  drain("stray messages");
  check(errors_lost > 0, "no report lost under a burst of two errors a cycle");
  check(error_log.size() + errors_lost == 2 * STRAYS, $sformatf(
        "%0d errors reported and %0d lost, %0d sent", error_log.size(), errors_lost,
        2 * STRAYS));
  foreach (error_log[i]) check(error_log[i].kind == ERR_PROTOCOL, "error kind");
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

function automatic h2d_req_t make_host_req(int serial);
  h2d_req_t request;
  request.op   = h2d_req_op_e'($urandom_range(0, 1));
  request.tag  = HOST_TAG_W'(serial);
  request.line = {$urandom, $urandom};
  return request;
endfunction

function automatic void push_host_read_line(int serial);
  line_t line;
  line = '{
      DDATA_HOST_RD,
      LINK_TAG_W'(HOST_TAG_W'(serial)),
      2'($urandom_range(0, 3)),
      random_line_data()
  };
  expect_line[line_key(DDATA_HOST_RD, line.tag)] = line;
  push_beats(dev_rbeat_todo, line);
endfunction

// d build: host requests, host write data, host responses, read data and the bias handshake
task automatic test_device_memory_routing();
  int count;
  int serial;
  link_tag_t bias_tag;
  start_test("device_memory_routing");
  // host requests before LinkResetAck are dropped and earn no credit
  req_force = 1'b1;
  for (int i = 0; i < 3; i++) home_req_q.push_back(make_host_req(i));
  bring_up(1'b1);
  req_force = 1'b0;
  check(dev_reqs_seen == 0 && req_credits_seen == 0, "host request taken before link up");

  if (!DEVICE_MEM) begin
    // the h build has no host requests: nothing reaches the device memory port
    req_force = 1'b1;
    for (int i = 0; i < 4; i++) home_req_q.push_back(make_host_req(i));
    push_rsp(HRSP_BIAS_GRANT, '1, 1'b0, 1'b1);
    tick(30);
    req_force = 1'b0;
    check(dev_reqs_seen == 0 && req_credits_seen == 0 && bias_grants_seen == 0,
          "h build routed a d build message");
    check(error_log.size() == 1, "BiasGrant in the h build must be a protocol error");
    drain("h build");
    end_test();
    return;
  end

  // requests flow one a cycle and each freed entry returns one credit
  count = 40;
  dev_free_delay = 30;
  for (int i = 0; i < count; i++) home_req_q.push_back(make_host_req(i));
  drain("host requests");
  check(dev_reqs_seen == count, "host requests missing at the device memory unit");
  tick(40);
  check(req_credits_seen == count && home_req_credits == H2D_REQ_CREDITS,
        "host request credits not all returned");

  // host write beats go to the device memory unit, not to a bank
  for (int i = 0; i < 12; i++) push_data(HDATA_HOST_WR, link_tag_t'(HOST_TAG_W'(i)), 1'b0);
  drain("host write data");
  check(dev_wdata_seen == 12 && bank_deliveries == 0, "host write data misrouted");
  check(home_data_credits == H2D_DATA_CREDITS, "host write data credits not returned");

  // responses, more than the d2h RSP credits
  for (int i = 0; i < D2H_RSP_CREDITS + 8; i++) begin
    dev_rsp_todo.push_back('{d2h_rsp_op_e'($urandom_range(0, 2)), HOST_TAG_W'($urandom)});
  end
  credit_gap = 2;
  drain("host responses");
  credit_gap = 0;
  check(host_rsps_seen == D2H_RSP_CREDITS + 8, "host responses missing");

  // read data in turn with writebacks, behind snoop data
  serial = 0;
  answer_policy = ANSWER_DATA;
  answer_delay = 0;
  for (int i = 0; i < 16; i++) begin
    push_host_read_line(i);
    for (int b = 0; b < BANKS; b++) begin
      if (i < 8) lreq_todo[b].push_back(make_lreq(b, DREQ_DIRTY_EVICT, serial++));
    end
  end
  tick(4);
  push_snoop(0, 1'b0);
  drain("host read data");
  check(priority_violations == 0, "writeback beat taken while a snoop beat was offered");
  check(both_classes_offered >= 8, "host read data never met writeback beats");
  check(
      host_beats_when_both * 10 >= both_classes_offered * 4 &&
            host_beats_when_both * 10 <= both_classes_offered * 6,
      $sformatf(
      "host read data took %0d of %0d contended beats, in turn is half",
      host_beats_when_both,
      both_classes_offered
      ));

  // BiasAcquire leaves on d2h REQ with the all-ones tag, BiasGrant comes back as a pulse
  dev_acquire_todo.push_back({$urandom, $urandom});
  dev_acquire_todo.push_back({$urandom, $urandom});
  lreq_todo[0].push_back(make_lreq(0, DREQ_RD_OWN, 1));
  drain("bias acquire");
  check(req_log.size() >= 2, "BiasAcquire not sent");
  bias_tag = '1;
  push_rsp(HRSP_BIAS_GRANT, bias_tag, 1'b0, 1'b1);
  push_rsp(HRSP_BIAS_GRANT, bias_tag, 1'b0, 1'b1);
  drain("bias grant");
  check(bias_grants_seen == 2, "BiasGrant not passed to the device memory unit");
  check(bank_deliveries == 0, "BiasGrant delivered to a bank");
  check(error_log.size() == 0, "unexpected error report");
  check(home_rsp_credits == H2D_RSP_CREDITS, "BiasGrant credits not returned");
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
  test_data_credit_starvation();
  test_writeback_pairing();
  test_snoop_data_priority();
  test_snoop_credit_timing();
  test_eight_snoop_credits();
  test_device_memory_routing();
  test_protocol_errors();
  if (!DEVICE_MEM) test_error_overrun();
  test_reset_in_traffic();
  test_request_rate();
  test_random_mix();
  $display("host_agent: %0d passed, %0d failed", tests_passed, tests_failed);
  $finish;
end
