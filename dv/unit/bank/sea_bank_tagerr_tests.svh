// tag errors in more than one way of a set, and a tag repair that meets a fill install
class sea_bank_tagerr_tests extends sea_bank_review_tests;
  // a tag bit of the first copy, so the flipped entry names another line
  localparam int unsigned TAG_CODE_BIT = 20;

  int unsigned next_set;

  function new(sea_bank_env env);
    super.new(env);
    next_set = $urandom_range(settings.sets - 1);
  endfunction

  static function bit owns(string name);
    case (name)
      "dir_tag_errors_two_ways", "dir_tag_repair_install", "dir_tag_errors_all_ways": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task run(string name);
    env.wait_sweep();
    env.driver.idle_percent = 0;
    env.monitor.ready_percent = 100;
    snooper.ready_percent = 100;
    if (name == "dir_tag_errors_two_ways") dir_tag_errors_two_ways();
    else if (name == "dir_tag_errors_all_ways") dir_tag_errors_all_ways();
    else dir_tag_repair_install();
    env.wait_idle();
  endtask

  // an empty set for each case
  function int unsigned unused_set();
    next_set = (next_set + 1) % settings.sets;
    return next_set;
  endfunction

  // correctable tag errors of any line taken from the queue, each report counting the further
  // ways of its lookup too
  function int unsigned take_tag_reports();
    error_event_t found;
    int unsigned count;
    count = 0;
    while (env.take_error(ERR_TAG_CE, '0, 1'b0, found)) begin
      count += 1 + int'(found.report.more_ce);
      check(found.report.more_ue == 0, $sformatf(
            "tag report of line %h counts %0d uncorrectable errors with a correctable one",
            found.report.line, found.report.more_ue));
    end
    return count;
  endfunction

  // two ways of a set carry single-bit tag errors in their first copies, the upper one a dirty
  // line. a load of the lower line repairs its way, and a snoop or a store of the dirty line
  // follows it by 0 to 8 cycles, so that one of them is read with both errors and decides while
  // or after the lower repair is written
  task dir_tag_errors_two_ways();
    for (int offset = 0; offset <= 8; offset++) begin
      for (int variant = 0; variant < 3 && !env.stopped; variant++) begin
        two_ways_case(offset, variant);
      end
    end
  endtask

  task two_ways_case(int offset, int variant);
    line_addr_t lines[$];
    line_addr_t clean;
    line_addr_t dirty;
    line_data_t value;
    int unsigned clean_serial;
    int unsigned dirty_serial;
    int unsigned serials[$];
    link_request_t request;
    snoop_answer_t answer;
    int unsigned reports;
    string where;
    where = $sformatf("two tag errors, offset %0d, variant %0d", offset, variant);
    settings.lines_of_set(unused_set(), 2, lines);
    clean = lines[0];
    dirty = lines[1];

    // both misses read the set clean and reserve ways 0 and 1; the installs carry the errors
    home.hold_line[clean] = 1'b1;
    home.hold_line[dirty] = 1'b1;
    home.force_choice(clean, CHOICE_E);
    home.force_choice(dirty, CHOICE_M);
    clean_serial = env.load(clean, 0, 0);
    env.wait_sent(clean, DREQ_RD_SHARED, 0, request);
    dirty_serial = env.store(dirty, random_line(), some_words(), 0, 0);
    env.wait_sent(dirty, DREQ_RD_OWN, 0, request);
    wait_accepted();
    env.inject(INJ_TAG, TAG_CODE_BIT, 0, 1'b0, 1'b0, 0);
    home.hold_line[clean] = 1'b0;
    env.wait_injected();
    env.wait_done(clean_serial);
    // the arm must be seen clear between two injections
    env.wait_cycles(4);
    env.inject(INJ_TAG, TAG_CODE_BIT, 0, 1'b0, 1'b0, 0);
    home.hold_line[dirty] = 1'b0;
    env.wait_injected();
    env.wait_done(dirty_serial);
    env.wait_idle();

    serials.push_back(env.load(clean, 0, 0));
    env.wait_cycles(offset);
    case (variant)
      0: snooper.submit(SNP_INV, dirty);
      1: snooper.submit(SNP_SHARED, dirty);
      default: serials.push_back(env.store(dirty, random_line(), some_words(), 0, 1));
    endcase
    wait_all(serials);
    env.wait_idle();

    if (variant < 2) begin
      value = model.current(dirty);
      expect_answer(dirty, 0, (variant == 0) ? SRSP_I_FWD_M : SRSP_S_FWD_M, where, answer);
      check(answer.data === value, $sformatf(
            "%s: snoop of dirty line %h forwarded other data than the line holds", where, dirty));
    end else begin
      expect_line_requests(dirty, 1, where);
    end
    // the load reads both errors, or the follower reads the upper one after the repair of the
    // lower; either way each error is logged once
    env.wait_cycles(8);
    reports = take_tag_reports();
    check(reports == 2, $sformatf("%s: %0d tag errors logged for two injections", where, reports));
    check_final_image(dirty, where);
    check_final_image(clean, where);
  endtask

  // a miss evicts a clean line of a full set, and its invalidation of the way reserved for the
  // fill carries a tag error. a load of the set reads that error from 4 cycles before the
  // grant to 20 after it, so that one repair is decided in the cycle before the install of the
  // line into the same way. the store performed from the fill must stay
  task dir_tag_repair_install();
    for (int offset = -4; offset <= 20 && !env.stopped; offset++) begin
      repair_install_case(offset);
    end
  endtask

  task repair_install_case(int offset);
    line_addr_t lines[$];
    line_addr_t filling;
    int unsigned serials[$];
    link_request_t request;
    longint due;
    int unsigned reports;
    string where;
    where = $sformatf("tag repair against an install, offset %0d", offset);
    settings.lines_of_set(unused_set(), settings.ways + 1, lines);
    filling = lines[settings.ways];
    for (int unsigned w = 0; w < settings.ways; w++) begin
      bring_in(lines[w], MESI_E);
    end
    env.wait_idle();

    home.hold_line[filling] = 1'b1;
    home.force_choice(filling, CHOICE_M);
    env.inject(INJ_TAG, TAG_CODE_BIT, 0, 1'b0, 1'b0, 0);
    serials.push_back(env.store(filling, random_line(), some_words(), 0, 0));
    env.wait_sent(filling, DREQ_RD_OWN, 0, request);
    env.wait_injected();
    wait_accepted();
    home.beat_spread = 0;
    home.forced_delay[filling] = 12;
    home.hold_line[filling] = 1'b0;
    wait_due(request.tag, 1'b0, due);
    wait_until(due + offset - 1, where);
    // the line touched last is never the victim
    serials.push_back(env.load(lines[settings.ways-1], 0, 1));
    wait_all(serials);
    env.wait_idle();

    env.wait_done(env.load(filling));
    expect_line_requests(filling, 1, where);
    // the install may replace the way before any read finds the error
    reports = take_tag_reports();
    check(reports <= 1, $sformatf("%s: %0d tag errors logged for one injection", where, reports));
    home.forced_delay.delete(filling);
    restore_home();
    check_final_image(filling, where);
  endtask

  // every way of a set carries a single-bit tag error in its first copy, a different code bit
  // in each, and the highest way holds a dirty line. a snoop of each line in turn, each after
  // the set is filled again, must be answered within the snoop bound, and every error logged
  // exactly once. the errors are installed by misses that all read the set before the first
  // install, so a bank with fewer mshrs than ways carries them in as many ways as it has mshrs,
  // and its other ways hold clean lines brought in first
  task dir_tag_errors_all_ways();
    for (int unsigned target = 0; target < settings.ways && !env.stopped; target++) begin
      all_ways_case(target, target % 2 == 0 ? SNP_SHARED : SNP_INV);
    end
  endtask

  task all_ways_case(int unsigned target, h2d_snp_op_e op);
    line_addr_t lines[$];
    int unsigned serials[$];
    link_request_t request;
    snoop_answer_t answer;
    d2h_snprsp_op_e expected;
    line_data_t value;
    int unsigned reports;
    int unsigned dirty;
    int unsigned flagged;
    int unsigned first;
    string where;
    flagged = settings.mshrs_per_bank < settings.ways ? settings.mshrs_per_bank : settings.ways;
    first = settings.ways - flagged;
    where = $sformatf("tag errors in %0d of %0d ways, snoop %0d of way %0d", flagged,
                      settings.ways, op, target);
    settings.lines_of_set(unused_set(), settings.ways, lines);
    dirty = settings.ways - 1;

    // clean lines without errors in the ways the misses cannot cover
    for (int unsigned w = 0; w < first; w++) begin
      bring_in(lines[w], MESI_E);
    end
    env.wait_idle();

    // every miss reads the set clean and reserves its own way before any install
    for (int unsigned w = first; w < settings.ways; w++) begin
      home.hold_line[lines[w]] = 1'b1;
      home.force_choice(lines[w], w == dirty ? CHOICE_M : CHOICE_E);
      if (w == dirty) serials.push_back(env.store(lines[w], random_line(), some_words(), 0, 0));
      else serials.push_back(env.load(lines[w], 0, 0));
      env.wait_sent(lines[w], w == dirty ? DREQ_RD_OWN : DREQ_RD_SHARED, 0, request);
    end
    wait_accepted();

    // each install takes one injection, and the arm is seen clear between two
    for (int unsigned w = first; w < settings.ways; w++) begin
      env.inject(INJ_TAG, TAG_CODE_BIT + w, 0, 1'b0, 1'b0, 0);
      home.hold_line[lines[w]] = 1'b0;
      env.wait_injected();
      env.wait_done(serials[w-first]);
      env.wait_cycles(4);
    end
    env.wait_idle();
    check(take_tag_reports() == 0, $sformatf("%s: tag errors logged before any lookup", where));

    snooper.submit(op, lines[target]);
    if (target == dirty) expected = (op == SNP_INV) ? SRSP_I_FWD_M : SRSP_S_FWD_M;
    else expected = (op == SNP_INV) ? SRSP_I : SRSP_S;
    value = model.current(lines[target]);
    expect_answer(lines[target], 0, expected, where, answer);
    check(answer.latency <= SNOOP_BOUND_CYCLES, $sformatf(
          "%s: snoop answered after %0d cycles, beyond the bound of %0d", where, answer.latency,
          SNOOP_BOUND_CYCLES));
    if (target == dirty) begin
      check(answer.data === value, $sformatf(
            "%s: snoop of dirty line %h forwarded other data than the line holds", where,
            lines[target]));
    end
    env.wait_idle();

    // one report for the lowest way, counting the others, and nothing left in the set
    reports = take_tag_reports();
    check(reports == flagged, $sformatf(
          "%s: %0d tag errors logged for %0d injections", where, reports, flagged));
    serials.delete();
    foreach (lines[w]) begin
      if (w != target || op != SNP_INV) serials.push_back(env.load(lines[w], 0, 1));
    end
    wait_all(serials);
    env.wait_idle();
    reports = take_tag_reports();
    check(reports == 0, $sformatf("%s: %0d tag errors logged reading the set back", where,
                                  reports));
    foreach (lines[w]) begin
      expect_line_requests(lines[w], 1, where);
      check_final_image(lines[w], where);
    end
  endtask
endclass
