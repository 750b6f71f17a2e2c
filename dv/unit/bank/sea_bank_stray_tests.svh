// responses and grant beats that answer no request: each is reported once as ERR_PROTOCOL,
// changes nothing and leaves the requests that are out to finish with the home's own data
class sea_bank_stray_tests extends sea_bank_op_tests;
  int unsigned strays_expected;

  function new(sea_bank_env env);
    super.new(env);
  endfunction

  function bit known(string name);
    case (name)
      "dir_stray_idle", "dir_stray_live", "dir_stray_victim": return 1'b1;
      "dir_stray_unsent", "dir_stray_retry_beat", "dir_stray_grant_state": return 1'b1;
      default: return super.known(name);
    endcase
  endfunction

  task run(string name);
    case (name)
      "dir_stray_idle", "dir_stray_live", "dir_stray_victim", "dir_stray_unsent",
          "dir_stray_retry_beat", "dir_stray_grant_state": begin
        env.wait_sweep();
        case (name)
          "dir_stray_idle": dir_stray_idle();
          "dir_stray_live": dir_stray_live();
          "dir_stray_unsent": dir_stray_unsent();
          "dir_stray_retry_beat": dir_stray_retry_beat();
          "dir_stray_grant_state": dir_stray_grant_state();
          default: dir_stray_victim();
        endcase
        env.wait_idle();
        expect_stray_reports("end of test");
      end
      default: super.run(name);
    endcase
  endtask

  function link_tag_t tag_of(bit victim, int unsigned index, int unsigned gen);
    link_tag_t tag;
    tag.victim = victim;
    tag.bank = BANK_IDX_W'(settings.bank_index);
    tag.index = MSHR_IDX_W'(index);
    tag.gen = MSHR_GEN_W'(gen);
    return tag;
  endfunction

  function void stray_rsp(h2d_rsp_op_e op, link_tag_t tag, bit with_data);
    h2d_rsp_t rsp;
    rsp.op = op;
    rsp.with_data = with_data;
    rsp.tag = tag;
    home.stray_rsps.push_back(rsp);
    strays_expected++;
  endfunction

  function void stray_beat(link_tag_t tag, bit beat);
    beat_item_t item;
    item.due = 0;
    item.tag = tag;
    item.beat = beat;
    item.poison = 1'b0;
    item.data = random_line()[BEAT_W-1:0];
    home.stray_beats.push_back(item);
    strays_expected++;
  endfunction

  task drive_strays();
    while ((home.stray_rsps.size() != 0 || home.stray_beats.size() != 0) && !env.stopped) begin
      @(posedge env.tb_vif.clk);
    end
    env.wait_cycles(12);
  endtask

  // every stray so far is one ERR_PROTOCOL report of this bank, and nothing else is reported
  function void expect_stray_reports(string where);
    int unsigned protocol;
    error_event_t others[$];
    protocol = 0;
    foreach (env.error_events[i]) begin
      if (env.error_events[i].report.kind == ERR_PROTOCOL) begin
        protocol++;
        check(env.error_events[i].report.bank == BANK_IDX_W'(settings.bank_index), $sformatf(
              "%s: protocol error reported for bank %0d", where, env.error_events[i].report.bank));
      end else begin
        others.push_back(env.error_events[i]);
      end
    end
    check(protocol == strays_expected, $sformatf(
          "%s: %0d protocol errors reported for %0d stray messages", where, protocol,
          strays_expected));
    env.error_events = others;
    strays_expected = 0;
  endfunction

  // an ordinary miss still works, with the home's data
  task check_link_alive(string where);
    line_addr_t line;
    line = fresh_line();
    home.force_choice(line, CHOICE_E);
    env.wait_done(env.load(line));
    line = fresh_line();
    home.force_choice(line, CHOICE_M);
    env.wait_done(env.store(line, random_line(), word_mask(3)));
    env.wait_idle();
    expect_line_requests(line, 1, where);
  endtask

  task dir_stray_idle();
    int unsigned last;
    last = settings.mshrs_per_bank - 1;

    // grants, retries and beats for mshrs that are idle, in every generation
    for (int unsigned gen = 0; gen < 4; gen++) begin
      stray_rsp(HRSP_GRANT_S, tag_of(1'b0, last, gen), 1'b0);
    end
    drive_strays();
    stray_rsp(HRSP_GRANT_E, tag_of(1'b0, 0, 1), 1'b1);
    stray_beat(tag_of(1'b0, 0, 1), 1'b0);
    stray_beat(tag_of(1'b0, 0, 1), 1'b1);
    drive_strays();
    stray_rsp(HRSP_RETRY, tag_of(1'b0, last, 0), 1'b0);
    stray_rsp(HRSP_GRANT_M, tag_of(1'b0, last, 2), 1'b0);
    drive_strays();
    expect_stray_reports("idle mshrs");

    // indexes beyond the bank's mshrs and victim entries
    if (settings.mshrs_per_bank < (1 << MSHR_IDX_W)) begin
      stray_rsp(HRSP_GRANT_E, tag_of(1'b0, settings.mshrs_per_bank, 0), 1'b1);
      stray_beat(tag_of(1'b0, settings.mshrs_per_bank, 0), 1'b0);
      drive_strays();
    end
    stray_rsp(HRSP_WB_ACK, tag_of(1'b1, VICTIMS_PER_BANK, 0), 1'b0);
    drive_strays();
    expect_stray_reports("indexes out of range");

    // WbAck for an idle victim entry, and messages whose victim bit does not fit the opcode
    stray_rsp(HRSP_WB_ACK, tag_of(1'b1, VICTIMS_PER_BANK - 1, 0), 1'b0);
    stray_rsp(HRSP_WB_ACK, tag_of(1'b0, 0, 0), 1'b0);
    stray_rsp(HRSP_GRANT_S, tag_of(1'b1, 0, 0), 1'b0);
    stray_beat(tag_of(1'b1, 1, 0), 1'b1);
    drive_strays();
    expect_stray_reports("idle victim entries");

    check_link_alive("miss after stray messages");
  endtask

  // strays naming an mshr whose request is out: another generation, a grant without the data
  // a RdShared needs, and a second grant after the real one
  task dir_stray_live();
    line_addr_t line;
    link_request_t request;
    link_tag_t other_gen;
    int unsigned serial;
    bit found;

    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_E);
    serial = env.load(line);
    found = 1'b0;
    repeat (400) begin
      if (home.find_sent(line, DREQ_RD_SHARED, 0, request)) begin
        found = 1'b1;
        break;
      end
      @(posedge env.tb_vif.clk);
    end
    check(found, "RdShared of the held line never sent");
    if (!found) return;

    other_gen = request.tag;
    other_gen.gen = request.tag.gen + 1'b1;
    stray_rsp(HRSP_GRANT_M, other_gen, 1'b1);
    stray_beat(other_gen, 1'b0);
    stray_beat(other_gen, 1'b1);
    drive_strays();
    stray_rsp(HRSP_RETRY, other_gen, 1'b0);
    stray_rsp(HRSP_GRANT_S, request.tag, 1'b0);
    drive_strays();
    check(!model.done(serial), "load answered by a stray grant");
    expect_stray_reports("live mshr");

    // the real grant brings the home's data, which the model checks
    home.hold_line[line] = 1'b0;
    env.wait_done(serial);
    env.wait_idle();
    expect_sent(line, DREQ_RD_SHARED, 1, "held line after strays");

    // the same tag again once the mshr is free
    stray_rsp(HRSP_GRANT_E, request.tag, 1'b1);
    stray_beat(request.tag, 1'b1);
    stray_beat(request.tag, 1'b0);
    drive_strays();
    expect_stray_reports("repeated grant");
    env.wait_done(env.load(line));

    check_link_alive("miss after stray grants");
  endtask

  // a WbAck naming a victim entry that waits for its own WbAck, in another generation, and one
  // naming a free entry, leave the entry waiting
  task dir_stray_victim();
    int unsigned set;
    line_addr_t lines[$];
    link_request_t request;
    bit found;
    int unsigned victim;

    set = $urandom_range(settings.sets - 1);
    settings.lines_of_set(set, 2 * settings.ways, lines);
    bring_in(lines[0], MESI_M);
    env.wait_idle();
    home.hold_ack[lines[0]] = 1'b1;
    for (int i = 1; i < lines.size(); i++) begin
      home.force_choice(lines[i], CHOICE_E);
      void'(env.load(lines[i]));
    end
    found = 1'b0;
    repeat (2000) begin
      if (home.find_sent(lines[0], DREQ_DIRTY_EVICT, 0, request)) begin
        found = 1'b1;
        break;
      end
      @(posedge env.tb_vif.clk);
    end
    check(found, "the dirty line was never evicted");
    if (!found) begin
      home.release_acks(lines[0]);
      return;
    end
    env.wait_cycles(40);

    victim = request.tag.index;
    stray_rsp(HRSP_WB_ACK, tag_of(1'b1, victim, 1), 1'b0);
    stray_rsp(HRSP_WB_ACK, tag_of(1'b1, (victim + 1) % VICTIMS_PER_BANK, 0), 1'b0);
    stray_rsp(HRSP_GRANT_E, tag_of(1'b1, victim, 0), 1'b1);
    drive_strays();
    expect_stray_reports("victim waiting for its WbAck");

    // the line is held by its victim entry until the real WbAck
    begin
      int unsigned serial;
      serial = env.load(lines[0]);
      env.wait_cycles(60);
      expect_line_requests(lines[0], 2, "line of a victim still waiting for WbAck");
      home.release_acks(lines[0]);
      env.wait_done(serial);
    end
    env.wait_idle();
    expect_line_requests(lines[0], 3, "line refetched after its WbAck");
  endtask

  // the faulty home answers the request the bank offers while the link holds it back; each
  // answer is a stray, since the request has not been sent. the offer is let out once answered
  task early_answers(int unsigned limit, output bit victim_answered);
    int unsigned answered;
    longint start;
    answered = home.fault_early_tags.size();
    victim_answered = 1'b0;
    for (int unsigned i = 0; i < limit; i++) begin
      if (i != 0) begin
        home.ready_percent = 100;
        @(posedge env.tb_vif.clk);
        home.ready_percent = 0;
      end
      start = env.cycle;
      while (home.fault_early_tags.size() == answered && !env.stopped) begin
        @(posedge env.tb_vif.clk);
        if (env.cycle - start > 400) begin
          sea_bank_log::error("no request offered to the faulty home");
          return;
        end
      end
      answered = home.fault_early_tags.size();
      strays_expected++;
      drive_strays();
      if (home.fault_early_tags[answered-1].victim) begin
        victim_answered = 1'b1;
        return;
      end
    end
  endtask

  // responses before the request leaves: a Retry, then a grant with both beats, then for a
  // dirty victim a WbAck before its DirtyEvict leaves. none changes a thing, and each request
  // goes out once and takes the home's own answer
  task dir_stray_unsent();
    line_addr_t line;
    line_addr_t lines[$];
    int unsigned serial;
    int unsigned set;
    link_tag_t tag;
    bit victim_answered;

    line = fresh_line();
    home.force_choice(line, CHOICE_S);
    home.ready_percent = 0;
    home.fault_early = 1'b1;
    home.fault_early_op = HRSP_RETRY;
    home.fault_early_with_data = 1'b0;
    serial = env.load(line);
    early_answers(1, victim_answered);
    if (home.fault_early_tags.size() == 0) return;
    tag = home.fault_early_tags[0];
    stray_rsp(HRSP_GRANT_E, tag, 1'b1);
    stray_beat(tag, 1'b0);
    stray_beat(tag, 1'b1);
    drive_strays();
    check(!model.done(serial), "load answered before its request left");
    check(home.count_line(line) == 0, "RdShared left while the link held it");
    expect_stray_reports("answers to an offered RdShared");
    home.fault_early = 1'b0;
    home.ready_percent = 100;
    env.wait_done(serial);
    env.wait_idle();
    expect_sent(line, DREQ_RD_SHARED, 1, "RdShared answered early");
    serial = env.store(line, random_line(), word_mask(3));
    env.wait_done(serial);
    env.wait_idle();
    expect_sent(line, DREQ_UPGRADE, 1, "store to the line granted S by the home");
    expect_stray_reports("after the home's grant");

    // a full set of dirty lines; the miss to one more line evicts one of them
    set = (settings.set_of(line) + 1) % settings.sets;
    settings.lines_of_set(set, settings.ways + 1, lines);
    for (int unsigned i = 0; i < settings.ways; i++) begin
      bring_in(lines[i], MESI_M);
    end
    env.wait_idle();
    home.force_choice(lines[settings.ways], CHOICE_E);
    home.ready_percent = 0;
    home.fault_early = 1'b1;
    home.fault_early_op = HRSP_GRANT_E;
    home.fault_early_with_data = 1'b1;
    serial = env.load(lines[settings.ways]);
    early_answers(4, victim_answered);
    check(victim_answered, "no writeback offered to the faulty home");
    expect_stray_reports("WbAck before the DirtyEvict left");
    home.fault_early = 1'b0;
    home.ready_percent = 100;
    env.wait_done(serial);
    env.wait_idle();
    expect_stray_reports("after the home's WbAck");
  endtask

  // a Retry after a beat of the grant has arrived is refused; the request is not sent again
  // and completes with the home's grant, whose repeated beat is a stray
  task dir_stray_retry_beat();
    line_addr_t line;
    link_request_t request;
    int unsigned serial;
    beat_item_t beat;
    line_data_t data;

    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_E);
    serial = env.load(line);
    env.wait_sent(line, DREQ_RD_SHARED, 0, request);
    data = home.memory_of(line);
    beat.due = 0;
    beat.tag = request.tag;
    beat.beat = 1'b0;
    beat.poison = 1'b0;
    beat.data = data[0+:BEAT_W];
    home.stray_beats.push_back(beat);
    drive_strays();
    stray_rsp(HRSP_RETRY, request.tag, 1'b0);
    drive_strays();
    check(!model.done(serial), "load answered without its grant");
    expect_stray_reports("Retry after a grant beat");

    home.hold_line[line] = 1'b0;
    env.wait_done(serial);
    env.wait_idle();
    strays_expected++;
    expect_stray_reports("home grant after the refused Retry");
    expect_sent(line, DREQ_RD_SHARED, 1, "RdShared after a refused Retry");
  endtask

  // grants in a state the request does not allow: M for RdShared, S for RdOwn, E with data or
  // S for Upgrade. each is refused and the home's own grant completes the request
  task dir_stray_grant_state();
    line_addr_t line;
    link_request_t request;
    int unsigned serial;

    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_S);
    serial = env.load(line);
    env.wait_sent(line, DREQ_RD_SHARED, 0, request);
    stray_rsp(HRSP_GRANT_M, request.tag, 1'b1);
    drive_strays();
    check(!model.done(serial), "load answered by GrantM");
    expect_stray_reports("GrantM for RdShared");
    home.hold_line[line] = 1'b0;
    env.wait_done(serial);
    env.wait_idle();
    serial = env.store(line, random_line(), word_mask(2));
    env.wait_done(serial);
    env.wait_idle();
    expect_sent(line, DREQ_UPGRADE, 1, "store after GrantS");

    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_M);
    serial = env.store(line, random_line(), '1);
    env.wait_sent(line, DREQ_RD_OWN, 0, request);
    stray_rsp(HRSP_GRANT_S, request.tag, 1'b1);
    drive_strays();
    check(!model.done(serial), "store answered by GrantS");
    expect_stray_reports("GrantS for RdOwn");
    home.hold_line[line] = 1'b0;
    env.wait_done(serial);
    env.wait_idle();
    expect_line_requests(line, 1, "store miss after GrantS");

    line = fresh_line();
    bring_in(line, MESI_S);
    env.wait_idle();
    home.hold_line[line] = 1'b1;
    serial = env.store(line, random_line(), word_mask(4));
    env.wait_sent(line, DREQ_UPGRADE, 0, request);
    stray_rsp(HRSP_GRANT_E, request.tag, 1'b1);
    stray_rsp(HRSP_GRANT_S, request.tag, 1'b0);
    drive_strays();
    check(!model.done(serial), "store answered by a grant short of M");
    expect_stray_reports("GrantE and GrantS for Upgrade");
    home.hold_line[line] = 1'b0;
    env.wait_done(serial);
    env.wait_idle();
    expect_sent(line, DREQ_UPGRADE, 1, "Upgrade after the refused grants");
    expect_stray_reports("after the home's grants");
    check_link_alive("miss after grants in the wrong state");
  endtask
endclass
