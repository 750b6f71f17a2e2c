// line operations: expected outcomes follow the maintenance rules of the interface
// specification (clean writes back an M line and keeps it E, invalidate drops it, clean-invalidate
// writes it back and drops it, done after the WbAck of the writeback or at once without one)
class sea_bank_op_tests extends sea_bank_tests;
  sea_bank_op_driver ops;

  function new(sea_bank_env env);
    super.new(env);
    ops = env.ops;
  endfunction

  function bit known(string name);
    case (name)
      "dir_op_line", "dir_op_owner", "dir_op_setway", "dir_op_clean_snoop",
      "dir_op_setway_atomic", "dir_op_poison", "rnd_op_flood", "rnd_ops":
      return 1'b1;
      default: return super.known(name);
    endcase
  endfunction

  task run(string name);
    case (name)
      "dir_op_line", "dir_op_owner", "dir_op_setway", "dir_op_clean_snoop",
      "dir_op_setway_atomic", "dir_op_poison", "rnd_op_flood", "rnd_ops": begin
        env.wait_sweep();
        case (name)
          "dir_op_line": dir_op_line();
          "dir_op_owner": dir_op_owner();
          "dir_op_setway": dir_op_setway();
          "dir_op_clean_snoop": dir_op_clean_snoop();
          "dir_op_setway_atomic": dir_op_setway_atomic();
          "dir_op_poison": dir_op_poison();
          "rnd_op_flood": rnd_op_flood();
          default: rnd_ops();
        endcase
        env.wait_idle();
      end
      default: super.run(name);
    endcase
  endtask

  // operations
  function line_op_t by_line(maint_op_e kind, line_addr_t line, op_src_e source = OP_SRC_MAINT);
    line_op_t op;
    op = '0;
    op.kind = kind;
    op.line = line;
    op.source = source;
    return op;
  endfunction

  function line_op_t by_setway(maint_op_e kind, int unsigned set, int unsigned way,
                               op_src_e source = OP_SRC_MAINT);
    line_op_t op;
    op = '0;
    op.kind = kind;
    op.by_setway = 1'b1;
    op.set = SET_IDX_W'(set);
    op.way = WAY_IDX_W'(way);
    op.source = source;
    return op;
  endfunction

  // one operation alone: submit it and wait for its done pulse
  task run_op(line_op_t op, output op_done_event_t done, output longint accepted_at,
              input longint limit = 3000);
    int unsigned done_before;
    longint start;
    done_before = ops.done_events.size();
    void'(ops.submit(op));
    start = env.cycle;
    while (ops.done_events.size() == done_before && !env.stopped) begin
      env.wait_cycles(1);
      if (env.cycle - start > limit) begin
        sea_bank_log::error(
            $sformatf(
            "line operation %0d on line %h not done within %0d cycles", op.kind, op.line, limit));
        done = '{source: OP_SRC_MAINT, error: 1'b0, cycle: 0};
        accepted_at = 0;
        return;
      end
    end
    done = ops.done_events[done_before];
    accepted_at = ops.accepted_items[ops.accepted_items.size()-1].accept_cycle;
    check(done.source == op.source, $sformatf(
          "done source %0d, expected %0d", done.source, op.source));
    check(ops.done_events.size() == done_before + 1, "more than one done for one operation");
  endtask

  // the writeback of a line sent at or after a cycle, and the cycle its WbAck was delivered
  function bit writeback_after(line_addr_t line, longint since, output link_request_t found,
                               output longint ack_cycle);
    foreach (home.sent[i]) begin
      if (home.sent[i].line == line && home.sent[i].cycle >= since &&
          home.sent[i].op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN}) begin
        found = home.sent[i];
        ack_cycle = -1;
        foreach (home.delivered[j]) begin
          if (home.delivered[j].rsp.op == HRSP_WB_ACK && home.delivered[j].rsp.tag == found.tag
              && home.delivered[j].cycle >= found.cycle) begin
            ack_cycle = home.delivered[j].cycle;
            break;
          end
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function string kind_name(maint_op_e kind);
    case (kind)
      MAINT_CLEAN: return "clean";
      MAINT_INV: return "invalidate";
      MAINT_CLEAN_INV: return "clean-invalidate";
      default: return "none";
    endcase
  endfunction

  // expected link message of an operation on a line held in a state
  function bit writes_back(maint_op_e kind, mesi_e state);
    return state == MESI_M && kind != MAINT_INV;
  endfunction

  function bit drops(maint_op_e kind, mesi_e state);
    return state != MESI_I && kind != MAINT_CLEAN;
  endfunction

  // checks after one operation: its writeback, its done after the WbAck, and the state left
  // behind, seen through the link messages of a load and a store that follow
  task check_op_outcome(maint_op_e kind, mesi_e state, line_addr_t line, longint accepted_at,
                        op_done_event_t done, line_data_t before_value, string where);
    link_request_t wb;
    longint ack_cycle;
    int unsigned misses;
    int unsigned serial;
    bit found;
    found = writeback_after(line, accepted_at, wb, ack_cycle);
    check(!done.error, $sformatf("%s: done_error set", where));
    if (writes_back(kind, state)) begin
      check(found, $sformatf("%s: no writeback", where));
      if (found) begin
        check(wb.op == (kind == MAINT_CLEAN ? DREQ_WB_CLEAN : DREQ_DIRTY_EVICT), $sformatf(
              "%s: writeback op %0d", where, wb.op));
        check(wb.data === before_value, $sformatf("%s: writeback data differs", where));
        check(!wb.poison, $sformatf("%s: writeback poisoned", where));
        check(ack_cycle >= 0 && done.cycle > ack_cycle, $sformatf(
              "%s: done at cycle %0d, WbAck delivered at %0d", where, done.cycle, ack_cycle));
      end
    end else begin
      check(!found, $sformatf("%s: writeback op %0d sent", where, wb.op));
    end

    // invalidate without writeback: the line reads what memory holds
    if (kind == MAINT_INV && state == MESI_M) begin
      model.mutate(line, home.memory_of(line));
    end

    // a dropped or absent line misses again; a kept one hits
    misses = home.count_sent(line, DREQ_RD_SHARED);
    serial = env.load(line);
    env.wait_done(serial);
    if (drops(kind, state) || state == MESI_I) begin
      check(home.count_sent(line, DREQ_RD_SHARED) == misses + 1, $sformatf(
            "%s: the load after the operation did not miss", where));
    end else begin
      check(home.count_sent(line, DREQ_RD_SHARED) == misses, $sformatf(
            "%s: the load after the operation missed", where));
    end
    // after a clean of M the line is E: a store hits without a link request
    if (kind == MAINT_CLEAN && state == MESI_M) begin
      int unsigned messages;
      env.wait_idle();
      messages = home.count_line(line);
      serial   = env.store(line, random_line(), word_mask(3));
      env.wait_done(serial);
      check(home.count_line(line) == messages, $sformatf(
            "%s: a store after the clean sent a link request (line not kept E)", where));
    end
  endtask

  // by-line operations on M, E, S and I lines
  task dir_op_line();
    maint_op_e kinds[3] = '{MAINT_CLEAN, MAINT_INV, MAINT_CLEAN_INV};
    mesi_e states[4] = '{MESI_M, MESI_E, MESI_S, MESI_I};
    foreach (kinds[k]) begin
      foreach (states[s]) begin
        line_addr_t line;
        line_data_t value;
        op_done_event_t done;
        longint accepted_at;
        string where;
        line  = fresh_line();
        where = $sformatf("%s of an %s line", kind_name(kinds[k]), states[s].name());
        if (states[s] != MESI_I) begin
          bring_in(line, states[s]);
        end
        env.wait_idle();
        value = model.current(line);
        run_op(by_line(kinds[k], line, op_src_e'((k + s) % 3)), done, accepted_at);
        check_op_outcome(kinds[k], states[s], line, accepted_at, done, value, where);
        env.wait_idle();
      end
    end
  endtask

  // an operation meeting an MSHR and fill of its line, then a victim entry of its line
  task dir_op_owner();
    line_addr_t line;
    line_addr_t others[$];
    int unsigned serial;
    op_done_event_t done;
    longint accepted_at;
    link_request_t wb;
    longint ack_cycle;
    link_request_t miss;
    int unsigned done_before;
    longint delivered_at;

    // a store miss waits for its grant; a clean issued meanwhile joins the fill's list, so it
    // sees the stored line and writes it back after the grant
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_M);
    serial = env.store(line, random_line(), '1);
    env.wait_sent(line, DREQ_RD_OWN, 0, miss);
    done_before = ops.done_events.size();
    void'(ops.submit(by_line(MAINT_CLEAN, line)));
    env.wait_cycles(60);
    check(ops.done_events.size() == done_before, "clean done while the line's miss was unanswered");
    check(home.count_sent(line, DREQ_WB_CLEAN) == 0, "clean wrote back before the grant");
    home.hold_line[line] = 1'b0;
    env.wait_done(serial);
    env.wait_idle();
    check(ops.done_events.size() == done_before + 1, "clean behind a fill not done once");
    check(writeback_after(line, 0, wb, ack_cycle), "clean behind a fill sent no writeback");
    check(wb.op == DREQ_WB_CLEAN && wb.data === model.current(line),
          "clean behind a fill: writeback is not a WbClean of the stored line");
    check(!home.find_delivery(miss.tag, HRSP_GRANT_M, delivered_at) || delivered_at < wb.cycle,
          "clean wrote back before the grant was delivered");

    // a dirty victim waits for its WbAck; a clean-invalidate of the evicted line waits with it
    line = fresh_line();
    bring_in(line, MESI_M);
    home.hold_ack[line] = 1'b1;
    settings.lines_of_set(settings.set_of(line), settings.ways, others);
    foreach (others[i]) begin
      serial = env.load(others[i]);
      env.wait_done(serial);
    end
    env.wait_sent(line, DREQ_DIRTY_EVICT, 0, wb);
    done_before = ops.done_events.size();
    void'(ops.submit(by_line(MAINT_CLEAN_INV, line)));
    env.wait_cycles(60);
    check(ops.done_events.size() == done_before, "clean-invalidate done before the victim's WbAck");
    home.release_acks(line);
    env.wait_idle();
    check(ops.done_events.size() == done_before + 1,
          "clean-invalidate behind a victim not done once");
    check(home.count_sent(line, DREQ_DIRTY_EVICT) == 1 && home.count_sent(line, DREQ_WB_CLEAN) == 0,
          "clean-invalidate behind a victim wrote the line back again");

    // an invalidate behind a load miss: the line is installed, then dropped
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_E);
    serial = env.load(line);
    env.wait_sent(line, DREQ_RD_SHARED, 0, miss);
    done_before = ops.done_events.size();
    void'(ops.submit(by_line(MAINT_INV, line)));
    env.wait_cycles(30);
    check(ops.done_events.size() == done_before,
          "invalidate done while the line's miss was unanswered");
    home.hold_line[line] = 1'b0;
    env.wait_done(serial);
    env.wait_idle();
    check(ops.done_events.size() == done_before + 1, "invalidate behind a fill not done once");
    done_before = home.count_sent(line, DREQ_RD_SHARED);
    serial = env.load(line);
    env.wait_done(serial);
    check(home.count_sent(line, DREQ_RD_SHARED) == done_before + 1,
          "the line invalidated behind its fill still hits");
  endtask

  // set/way operations on every way of a set that holds one dirty line and one clean line
  task dir_op_setway();
    int unsigned set;
    line_addr_t lines[$];
    op_done_event_t done;
    longint accepted_at;
    longint start;
    int unsigned serial;
    int unsigned done_before;
    set = $urandom_range(settings.sets - 1);
    settings.lines_of_set(set, 2, lines);
    bring_in(lines[0], MESI_M);
    bring_in(lines[1], MESI_E);
    env.wait_idle();

    // a clean of every way writes the dirty line back once and keeps both
    start = env.cycle;
    for (int w = 0; w < int'(settings.ways); w++) begin
      run_op(by_setway(MAINT_CLEAN, set, w), done, accepted_at);
    end
    env.wait_idle();
    check(home.count_sent(lines[0], DREQ_WB_CLEAN) == 1, "set/way clean of the set: no WbClean");
    check(home.count_line(lines[1]) == 1, "set/way clean wrote a clean line back");
    done_before = home.count_sent(lines[0], DREQ_RD_SHARED) +
        home.count_sent(lines[1], DREQ_RD_SHARED);
    serial = env.load(lines[0]);
    env.wait_done(serial);
    serial = env.load(lines[1]);
    env.wait_done(serial);
    check(home.count_sent(lines[0], DREQ_RD_SHARED) + home.count_sent(lines[1], DREQ_RD_SHARED
          ) == done_before, "a line missed after a set/way clean");

    // dirty it again; a clean-invalidate of every way writes it back once and drops both
    serial = env.store(lines[0], random_line(), '1);
    env.wait_done(serial);
    env.wait_idle();
    for (int w = 0; w < int'(settings.ways); w++) begin
      run_op(by_setway(MAINT_CLEAN_INV, set, w, OP_SRC_FLIP_SW), done, accepted_at);
    end
    env.wait_idle();
    check(home.count_sent(lines[0], DREQ_DIRTY_EVICT) == 1,
          "set/way clean-invalidate of the set: no DirtyEvict");
    serial = env.load(lines[0]);
    env.wait_done(serial);
    serial = env.load(lines[1]);
    env.wait_done(serial);
    check(home.count_sent(lines[0], DREQ_RD_SHARED) + home.count_sent(lines[1], DREQ_RD_SHARED
          ) == done_before + 2, "a line hit after a set/way clean-invalidate");

    // every way is now valid or invalid at random; an empty set completes at once
    set = (set + 1) % settings.sets;
    for (int w = 0; w < int'(settings.ways); w++) begin
      int unsigned messages;
      messages = home.sent.size();
      run_op(by_setway(MAINT_INV, set, w, OP_SRC_FLIP_HOST), done, accepted_at, 40);
      check(home.sent.size() == messages, "set/way invalidate of an empty way sent a message");
    end
  endtask

  // DR-09: a clean's victim entry answers snoops with data until its WbAck and holds requests
  task dir_op_clean_snoop();
    h2d_snp_op_e kinds[2] = '{SNP_INV, SNP_SHARED};
    foreach (kinds[k]) begin
      line_addr_t line;
      line_data_t value;
      snoop_answer_t answer;
      link_request_t wb;
      int unsigned done_before;
      int unsigned serial;
      int unsigned misses;
      longint ack_cycle;
      line = fresh_line();
      bring_in(line, MESI_M);
      env.wait_idle();
      value = model.current(line);
      home.hold_ack[line] = 1'b1;
      done_before = ops.done_events.size();
      void'(ops.submit(by_line(MAINT_CLEAN, line)));
      env.wait_sent(line, DREQ_WB_CLEAN, 0, wb);
      snooper.submit(kinds[k], line);
      expect_answer(line, 0, kinds[k] == SNP_INV ? SRSP_I_FWD_M : SRSP_S_FWD_M,
                    "snoop of a cleaned line before WbAck", answer);
      check(answer.data === value, "snoop answer of a cleaned line: data differs");
      // a load waits on the victim entry, the operation on its WbAck
      misses = home.count_sent(line, DREQ_RD_SHARED);
      serial = env.load(line);
      env.wait_cycles(40);
      check(ops.done_events.size() == done_before, "clean done before its WbAck");
      check(home.count_sent(line, DREQ_RD_SHARED) == misses,
            "a load of a cleaned line went to the home before the WbAck");
      home.release_acks(line);
      env.wait_done(serial);
      env.wait_idle();
      check(ops.done_events.size() == done_before + 1, "clean not done once after its WbAck");
      void'(writeback_after(line, 0, wb, ack_cycle));
      check(ack_cycle >= 0 && ops.done_events[done_before].cycle > ack_cycle,
            "clean done before the WbAck was delivered");
      check(home.count_sent(line, DREQ_RD_SHARED) == misses + (kinds[k] == SNP_INV ? 1 : 0),
            "load after a snooped clean: wrong number of misses");
    end
  endtask

  // DR-08: set/way clean-invalidates of the set race atomics on its lines; the model checks
  // every old value the atomics return
  task dir_op_setway_atomic();
    int unsigned set;
    line_addr_t  lines  [$];
    int unsigned rounds;
    set = $urandom_range(settings.sets - 1);
    settings.lines_of_set(set, 2, lines);
    rounds = 40;
    home.grant_delay_min = 1;
    home.grant_delay_max = 12;
    home.ack_delay_min = 1;
    home.ack_delay_max = 20;
    for (int r = 0; r < int'(rounds) && !env.stopped; r++) begin
      for (int i = 0; i < 4; i++) begin
        line_addr_t line;
        line = lines[$urandom_range(1)];
        void'(env.atomic(
            line,
            AMO_ADD,
            $urandom_range(
                1
            ),
            $urandom_range(
                1
            ) * 8,
            {
              $urandom(), $urandom()
            },
            '0,
            $urandom_range(
                3)
        ));
      end
      void'(ops.submit(by_setway(MAINT_CLEAN_INV, set, $urandom_range(settings.ways - 1))));
      if ($urandom_range(3) == 0) begin
        void'(ops.submit(by_line(MAINT_CLEAN_INV, lines[$urandom_range(1)])));
      end
      env.wait_cycles($urandom_range(12));
    end
    env.wait_idle(100000);
    // both lines read back as the model's, and clean-invalidated memory holds them
    foreach (lines[i]) begin
      int unsigned serial;
      serial = env.load(lines[i]);
      env.wait_done(serial);
    end
    foreach (lines[i]) void'(ops.submit(by_line(MAINT_CLEAN_INV, lines[i])));
    env.wait_idle();
    foreach (lines[i]) begin
      check(home.memory_of(lines[i]) === model.current(lines[i]), $sformatf(
            "line %h: memory after clean-invalidate differs from the model", lines[i]));
    end
  endtask

  // a double-bit error in a dirty line: the clean writes it back poisoned, flags done_error and
  // drops the line
  task dir_op_poison();
    line_addr_t line;
    op_done_event_t done;
    longint accepted_at;
    link_request_t wb;
    longint ack_cycle;
    int unsigned serial;
    line = fresh_line();
    bring_in(line, MESI_M);
    env.wait_idle();
    env.inject(INJ_DATA, 3, 9, 1'b1, 1'b0, 5);
    serial = env.store(line, random_line(), word_mask(5));
    env.wait_done(serial);
    env.wait_injected();
    env.wait_idle();
    run_op(by_line(MAINT_CLEAN, line), done, accepted_at);
    env.expect_error_report(ERR_DATA_UE, line);
    check(done.error, "clean of a line with a double-bit error: done_error not set");
    check(writeback_after(line, accepted_at, wb, ack_cycle) && wb.poison,
          "clean of a line with a double-bit error: writeback not poisoned");
    // the line was dropped: the load misses and gets the poisoned line back as an error
    serial = env.load(line, 0, -1, 1'b1);
    env.wait_done(serial);
    env.expect_error_report(ERR_POISON, line, 1'b0);
    check(home.count_sent(line, DREQ_RD_SHARED) == 1, "line kept after a poisoned clean");

    // a line granted M with poisoned data: the store gets SLVERR and the line is installed M
    // and poisoned; a clean-invalidate writes it back poisoned with done_error
    line = fresh_line();
    home.poison_next_grant[line] = 1'b1;
    home.force_choice(line, CHOICE_M);
    serial = env.store(line, random_line(), '1, 0, -1, 1'b1);
    env.wait_done(serial);
    env.expect_error_report(ERR_POISON, line);
    env.wait_idle();
    run_op(by_line(MAINT_CLEAN_INV, line), done, accepted_at);
    check(done.error, "clean-invalidate of a poisoned M line: done_error not set");
    check(writeback_after(line, accepted_at, wb, ack_cycle
          ) && wb.poison && wb.op == DREQ_DIRTY_EVICT,
          "clean-invalidate of a poisoned M line: no poisoned DirtyEvict");
  endtask

  // a snoop flood to absent lines while a range of operations runs: the snoop bound holds
  // (the snooper checks every answer) and the operations keep taking arbitration slots
  task rnd_op_flood();
    line_addr_t lines[$];
    int unsigned count;
    longint start;
    longint elapsed;
    longint gap;
    int first;
    count = 64;
    for (int i = 0; i < int'(count); i++) begin
      lines.push_back(fresh_line());
    end
    for (int i = 0; i < 8; i++) begin
      bring_in(lines[i*4], (i % 2) ? MESI_M : MESI_E);
    end
    env.wait_idle();
    snooper.ready_percent = 100;
    snooper.mutate_percent = 0;
    start = env.cycle;
    first = ops.accepted_items.size();
    foreach (lines[i]) void'(ops.submit(by_line(MAINT_CLEAN_INV, lines[i])));
    fork
      begin
        while ((ops.queue.size() != 0 || ops.open_ops() != 0) && !env.stopped) begin
          if (snooper.queue.size() < 2) begin
            snooper.submit(($urandom_range(1) != 0) ? SNP_INV : SNP_SHARED, fresh_line());
          end
          env.wait_cycles(1);
        end
      end
    join
    elapsed = env.cycle - start;
    // the arbitration share gives the operations one slot in four, and the bank's two-entry
    // queue takes the next one meanwhile, so one is taken at least every four cycles
    gap = 0;
    for (int i = first + 1; i < ops.accepted_items.size(); i++) begin
      longint step;
      step = ops.accepted_items[i].accept_cycle - ops.accepted_items[i-1].accept_cycle;
      if (step > gap) gap = step;
    end
    sea_bank_log::info($sformatf(
                       "%0d operations under a snoop flood in %0d cycles, %0d snoops, widest gap %0d",
                       count,
                       elapsed,
                       snooper.answers.size(),
                       gap
                       ));
    check(gap <= 4, $sformatf("operations accepted %0d cycles apart under the snoop flood", gap));
    check(elapsed <= longint'(count) * 4 + 200, $sformatf(
          "%0d operations took %0d cycles under the snoop flood", count, elapsed));
    env.wait_idle();
    for (int i = 0; i < 8; i++) begin
      check(home.count_sent(lines[i*4], DREQ_DIRTY_EVICT) == ((i % 2) ? 1 : 0), $sformatf(
            "line %h: wrong writeback under the flood", lines[i*4]));
    end
  endtask

  // random traffic with operations mixed in; clean and clean-invalidate keep every value, and
  // the home checks that no miss goes out while memory is stale
  task rnd_ops();
    line_addr_t pool[$];
    int unsigned pool_sets;
    int unsigned op_percent;
    int unsigned snoop_percent;
    int unsigned sets[$];
    pool_sets = 2;
    void'($value$plusargs("sets=%d", pool_sets));
    for (int s = 0; s < int'(pool_sets); s++) begin
      int unsigned set;
      set = $urandom_range(settings.sets - 1);
      sets.push_back(set);
      settings.lines_of_set(set, settings.ways + 2, pool);
    end
    requests = 2000;
    void'($value$plusargs("requests=%d", requests));
    op_percent = 15;
    snoop_percent = 5;
    void'($value$plusargs("ops=%d", op_percent));
    void'($value$plusargs("snoops=%d", snoop_percent));
    env.driver.idle_percent = 30;
    env.monitor.ready_percent = 80;
    home.ready_percent = 85;
    home.retry_percent = 10;
    home.grant_delay_min = 1;
    home.grant_delay_max = 40;
    home.ack_delay_min = 1;
    home.ack_delay_max = 30;
    home.request_latency_max = 4;
    snooper.ready_percent = 90;
    snooper.mutate_percent = 0;
    ops.idle_percent = 20;

    for (int i = 0; i < int'(requests) && !env.stopped; i++) begin
      line_addr_t  line;
      int unsigned choice;
      line   = pool[$urandom_range(pool.size()-1)];
      choice = $urandom_range(99);
      if (choice < 35) begin
        void'(env.load(line, $urandom_range(2)));
      end else if (choice < 75) begin
        void'(env.store(
            line,
            random_line(),
            ($urandom_range(
                1
            ) != 0) ? '1 : word_mask(
                $urandom_range(15)
            ),
            $urandom_range(
                2)
        ));
      end else begin
        bit wide;
        wide = $urandom_range(1);
        void'(env.atomic(
            line,
            AMO_ADD,
            wide,
            atomic_offset(
                wide
            ),
            {
              $urandom(), $urandom()
            },
            '0,
            $urandom_range(
                2)
        ));
      end
      if ($urandom_range(99) < op_percent && ops.queue.size() < 3) begin
        maint_op_e kind;
        op_src_e   source;
        kind   = ($urandom_range(1) != 0) ? MAINT_CLEAN : MAINT_CLEAN_INV;
        source = op_src_e'($urandom_range(2));
        if ($urandom_range(3) == 0) begin
          void'(ops.submit(
              by_setway(
                  kind,
                  sets[$urandom_range(
                      sets.size()-1
                  )],
                  $urandom_range(
                      settings.ways - 1
                  ),
                  source)
          ));
        end else begin
          void'(ops.submit(by_line(kind, pool[$urandom_range(pool.size()-1)], source)));
        end
      end
      if ($urandom_range(99) < snoop_percent && snooper.queue.size() < 4) begin
        snooper.submit(($urandom_range(1) != 0) ? SNP_INV : SNP_SHARED, pool[$urandom_range(
                       pool.size()-1)]);
      end
      while (env.driver.queue.size() > 6 && !env.stopped) begin
        env.wait_cycles(1);
      end
    end
    env.wait_idle(200000);
    if (env.stopped) begin
      return;
    end

    // a clean-invalidate of every line leaves memory equal to the model's image
    home.retry_percent = 0;
    ops.idle_percent   = 0;
    foreach (pool[i]) void'(ops.submit(by_line(MAINT_CLEAN_INV, pool[i])));
    env.wait_idle(50000);
    foreach (pool[i]) begin
      check(home.poisoned(pool[i]) || home.memory_of(pool[i]) === model.current(pool[i]), $sformatf(
            "line %h: memory after the final clean-invalidate differs from the model", pool[i]));
    end
    env.check_events();
  endtask
endclass
