// cases of the review of the s3 redesign, where state changes under a decision computed in s2.
// the testbench cannot see the pipeline, so each case is placed against the cycle a grant, Retry
// or WbAck reaches the bank, and the placement is swept over more cycles than the pipeline holds
class sea_bank_review_tests extends sea_bank_bound_tests;

  function new(sea_bank_env env);
    super.new(env);
  endfunction

  function bit known(string name);
    case (name)
      "dir_snoop_fill_merge", "dir_join_fill_install", "dir_join_victim_ack",
      "dir_grant_in_snoop_s2", "dir_set_misses_after_reset", "dir_snoop_then_store",
      "dir_wait_last_entry", "dir_tag_error_twice", "dir_retry_in_snoop_s2":
      return 1'b1;
      default: return super.known(name);
    endcase
  endfunction

  task run(string name);
    case (name)
      "dir_snoop_fill_merge", "dir_join_fill_install", "dir_join_victim_ack",
      "dir_grant_in_snoop_s2", "dir_set_misses_after_reset", "dir_snoop_then_store",
      "dir_wait_last_entry", "dir_tag_error_twice", "dir_retry_in_snoop_s2": begin
        env.wait_sweep();
        env.driver.idle_percent = 0;
        env.monitor.ready_percent = 100;
        snooper.ready_percent = 100;
        case (name)
          "dir_snoop_fill_merge": dir_snoop_fill_merge();
          "dir_join_fill_install": dir_join_fill_install();
          "dir_join_victim_ack": dir_join_victim_ack();
          "dir_grant_in_snoop_s2": dir_grant_in_snoop_s2();
          "dir_retry_in_snoop_s2": dir_retry_in_snoop_s2();
          "dir_set_misses_after_reset": dir_set_misses_after_reset();
          "dir_snoop_then_store": dir_snoop_then_store();
          "dir_wait_last_entry": dir_wait_last_entry();
          default: dir_tag_error_twice();
        endcase
        env.wait_idle();
      end
      default: super.run(name);
    endcase
  endtask

  // timing helpers
  task wait_until(longint target, string where);
    if (env.cycle > target) begin
      sea_bank_log::error($sformatf("%s: cycle %0d already passed", where, target));
    end
    while (env.cycle < target && !env.stopped) begin
      env.wait_cycles(1);
    end
  endtask

  // the cycle a queued grant, Retry or WbAck is due at the bank
  task wait_due(link_tag_t tag, bit ack, output longint due);
    longint start;
    start = env.cycle;
    due   = -1;
    while (due < 0 && !env.stopped) begin
      foreach (home.rsp_queue[i]) begin
        if (home.rsp_queue[i].rsp.tag == tag && (home.rsp_queue[i].rsp.op == HRSP_WB_ACK) == ack)
        begin
          due = home.rsp_queue[i].due;
        end
      end
      if (due < 0) begin
        if (env.cycle - start > 400) begin
          sea_bank_log::error($sformatf("no response for tag %h queued at the home", tag));
          return;
        end
        env.wait_cycles(1);
      end
    end
  endtask

  task wait_accepted();
    while (!env.driver.idle_now() && !env.stopped) begin
      env.wait_cycles(1);
    end
  endtask

  // a request of a same-line sequence, with the line's value before it
  function int unsigned sequence_store(line_addr_t line, ref line_data_t images[$],
                                       ref bit writes[$], input byte_mask_t mask, input int port);
    line_data_t data;
    data = random_line();
    images.push_back(merge_bytes(images[images.size()-1], data, mask));
    writes.push_back(1'b1);
    return env.store(line, data, mask, 0, port);
  endfunction

  function int unsigned sequence_load(line_addr_t line, ref line_data_t images[$],
                                      ref bit writes[$], input int port);
    images.push_back(images[images.size()-1]);
    writes.push_back(1'b0);
    return env.load(line, 0, port);
  endfunction

  function byte_mask_t some_words();
    return word_mask($urandom_range(15)) | word_mask($urandom_range(15));
  endfunction

  // the value a snoop saw places it among the line's requests: images[k] is the value before
  // request k. every request after a SnpInv, and every write after a SnpShared, must own the
  // line again, so a link request for the line must leave after the snoop arrived
  function void check_snoop_place(line_addr_t line, snoop_answer_t answer, line_data_t clean_value,
                                  line_data_t images[$], bit writes[$], longint presented,
                                  string where);
    line_data_t seen;
    int place;
    bit needs;
    bit asked;
    seen  = (answer.rsp.op inside {SRSP_I_FWD_M, SRSP_S_FWD_M}) ? answer.data : clean_value;
    place = -1;
    foreach (images[k]) begin
      if (images[k] === seen) begin
        place = k;
      end
    end
    if (answer.poison) begin
      return;
    end
    if (place < 0) begin
      sea_bank_log::error($sformatf(
                          "%s: snoop of line %h answered %0d with a value no order of the requests gives",
                          where,
                          line,
                          answer.rsp.op
                          ));
      return;
    end
    needs = 1'b0;
    for (int k = place; k < writes.size(); k++) begin
      if (answer.snp.op == SNP_INV || writes[k]) begin
        needs = 1'b1;
      end
    end
    asked = 1'b0;
    foreach (home.sent[i]) begin
      if (home.sent[i].line == line && home.sent[i].cycle >= presented &&
          home.sent[i].op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE}) begin
        asked = 1'b1;
      end
    end
    sea_bank_log::info($sformatf(
                       "%s: snoop answered %0d after %0d of %0d requests",
                       where,
                       answer.rsp.op,
                       place,
                       writes.size()
                       ));
    check(!needs || asked, $sformatf(
          "%s: snoop %0d of line %h answered %0d after %0d of %0d requests, and the later ones were performed without a new link request",
          where,
          answer.snp.op,
          line,
          answer.rsp.op,
          place,
          writes.size()
          ));
  endfunction

  // read the line back, then take it from the bank and compare the home's copy
  task check_final_image(line_addr_t line, string where);
    snoop_answer_t answer;
    int unsigned   answered;
    env.wait_idle();
    env.wait_done(env.load(line));
    answered = 0;
    foreach (snooper.answers[i]) begin
      if (snooper.answers[i].snp.line == line) begin
        answered++;
      end
    end
    snooper.submit(SNP_INV, line);
    env.wait_answer(line, answered, answer);
    env.wait_idle();
    if (!home.poisoned(line)) begin
      check(home.memory_of(line) === model.current(line), $sformatf(
            "%s: line %h at the home differs from the model after a final SnpInv", where, line));
    end
  endtask

  function void restore_home();
    home.beat_spread   = 3;
    home.ack_delay_min = 2;
    home.ack_delay_max = 8;
  endfunction

  // DR-21: the fill path merges waiting stores into the fill entry while a snoop of the line is
  // in s2. the snoop is presented from 6 cycles before the grant to 16 after it, so one of
  // them meets each store's merge
  task dir_snoop_fill_merge();
    for (int offset = -6; offset <= 16; offset++) begin
      for (int variant = 0; variant < 4 && !env.stopped; variant++) begin
        snoop_fill_merge_case(offset, variant);
      end
    end
  endtask

  task snoop_fill_merge_case(int offset, int variant);
    line_addr_t line;
    line_data_t images[$];
    bit writes[$];
    int unsigned serials[$];
    link_request_t request;
    snoop_answer_t answer;
    h2d_snp_op_e op;
    longint due;
    longint presented;
    line_data_t clean_value;
    bit store_first;
    string where;
    store_first = variant >= 2;
    op = (variant % 2 == 0) ? SNP_INV : SNP_SHARED;
    where = $sformatf("snoop %0d cycles after the grant, variant %0d", offset, variant);
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, store_first ? CHOICE_M : CHOICE_E);
    images.push_back(model.current(line));
    clean_value = home.memory_of(line);
    if (store_first) begin
      serials.push_back(sequence_store(line, images, writes, some_words(), 0));
    end else begin
      serials.push_back(sequence_load(line, images, writes, 0));
    end
    serials.push_back(sequence_store(line, images, writes, some_words(), 1));
    serials.push_back(sequence_store(line, images, writes, some_words(), 2));
    serials.push_back(sequence_load(line, images, writes, 3));
    serials.push_back(sequence_store(line, images, writes, some_words(), 1));
    env.wait_sent(line, store_first ? DREQ_RD_OWN : DREQ_RD_SHARED, 0, request);
    wait_accepted();
    home.beat_spread = 0;
    home.forced_delay[line] = 12;
    home.hold_line[line] = 1'b0;
    wait_due(request.tag, 1'b0, due);
    wait_until(due + offset - 1, where);
    presented = env.cycle + 1;
    snooper.submit(op, line);
    env.wait_answer(line, 0, answer);
    wait_all(serials);
    check_snoop_place(line, answer, clean_value, images, writes, presented, where);
    home.forced_delay.delete(line);
    restore_home();
    check_final_image(line, where);
  endtask

  // DR-21: requests join a fill entry that installs and frees in the same cycles. a stream of
  // requests from every port starts from 4 cycles before the grant to 14 after it
  task dir_join_fill_install();
    for (int offset = -4; offset <= 14; offset++) begin
      for (int variant = 0; variant < 3 && !env.stopped; variant++) begin
        line_addr_t line;
        int unsigned serials[$];
        link_request_t request;
        longint due;
        string where;
        where = $sformatf("stream %0d cycles after the grant, variant %0d", offset, variant);
        line = fresh_line();
        home.hold_line[line] = 1'b1;
        home.force_choice(line, (variant == 1) ? CHOICE_M : CHOICE_E);
        if (variant == 1) begin
          serials.push_back(env.store(line, random_line(), some_words(), 0, 0));
        end else begin
          serials.push_back(env.load(line, 0, 0));
        end
        env.wait_sent(line, (variant == 1) ? DREQ_RD_OWN : DREQ_RD_SHARED, 0, request);
        wait_accepted();
        home.beat_spread = 0;
        home.forced_delay[line] = 12;
        home.hold_line[line] = 1'b0;
        wait_due(request.tag, 1'b0, due);
        wait_until(due + offset - 1, where);
        for (int i = 0; i < 6; i++) begin
          case ((i + variant) % 3)
            0: serials.push_back(env.load(line, 0, i % 4));
            1: serials.push_back(env.store(line, random_line(), some_words(), 0, i % 4));
            default: begin
              if (variant == 2) begin
                serials.push_back(env.atomic(
                                  line, AMO_ADD, 1'b1, 8 * (i % 8), 64'(i + 1), 64'd0, 0, i % 4));
              end else begin
                serials.push_back(env.load(line, 0, i % 4));
              end
            end
          endcase
        end
        wait_all(serials);
        env.wait_idle();
        expect_line_requests(line, 1, where);
        home.forced_delay.delete(line);
        restore_home();
      end
    end
  endtask

  // a dirty line of a full set is pushed into the victim buffer, its WbAck held
  task make_victim(output line_addr_t victim);
    int unsigned set;
    line_addr_t  lines [$];
    int unsigned extra;
    set = $urandom_range(settings.sets - 1);
    settings.lines_of_set(set, 3 * settings.ways + 1, lines);
    victim = lines[0];
    bring_in(victim, MESI_M);
    home.hold_ack[victim] = 1'b1;
    extra = 1;
    while (home.count_sent(
        victim, DREQ_DIRTY_EVICT
    ) == 0 && extra < lines.size() && !env.stopped) begin
      home.force_choice(lines[extra], CHOICE_E);
      env.wait_done(env.load(lines[extra]));
      extra++;
    end
    check(home.count_sent(victim, DREQ_DIRTY_EVICT) == 1, "dirty line was not evicted");
  endtask

  // DR-21: requests join a victim entry that its WbAck frees. the stream starts from 6 cycles
  // before the WbAck to 8 after it, with no waiter or one waiter on the entry before
  task dir_join_victim_ack();
    for (int offset = -6; offset <= 8; offset++) begin
      for (int variant = 0; variant < 2 && !env.stopped; variant++) begin
        line_addr_t victim;
        int unsigned serials[$];
        link_request_t evict;
        longint due;
        string where;
        where = $sformatf("stream %0d cycles after the WbAck, %0d waiters before", offset, variant);
        make_victim(victim);
        env.wait_cycles(10);
        home.force_choice(victim, (offset % 2 == 0) ? CHOICE_E : CHOICE_M);
        if (variant == 1) begin
          serials.push_back(env.load(victim, 0, 0));
          wait_accepted();
          env.wait_cycles(8);
        end
        void'(home.find_sent(victim, DREQ_DIRTY_EVICT, 0, evict));
        home.ack_delay_min = 12;
        home.ack_delay_max = 12;
        home.release_acks(victim);
        wait_due(evict.tag, 1'b1, due);
        wait_until(due + offset - 1, where);
        for (int i = 0; i < 6; i++) begin
          if (i % 2 == 0) begin
            serials.push_back(env.load(victim, 0, i % 4));
          end else begin
            serials.push_back(env.store(victim, random_line(), some_words(), 0, i % 4));
          end
        end
        wait_all(serials);
        env.wait_idle();
        check(home.count_sent(victim, DREQ_RD_SHARED) + home.count_sent(victim, DREQ_RD_OWN) >= 1,
              $sformatf("%s: requests after the WbAck did not miss", where));
        restore_home();
        check_final_image(victim, where);
      end
    end
  endtask

  // DR-22: a GrantPending snoop in s2 while its grant or Retry arrives. kind 0 is an Upgrade
  // granted M without data, kind 1 an Upgrade answered Retry, kind 2 a RdOwn granted M with
  // data. the snoop is presented from 8 cycles before the response to 3 after it
  task dir_grant_in_snoop_s2();
    for (int offset = -8; offset <= 3; offset++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int variant = 0; variant < 2 && !env.stopped; variant++) begin
          grant_in_snoop_case(kind, offset, (variant == 0) ? SNP_INV : SNP_SHARED);
        end
      end
    end
  endtask

  // DR-22 with a Retry, kind 3: the home answers the re-issued Upgrade 60 cycles later. a snoop
  // that arrives 1 to 8 cycles before the Retry is held and released by it, so it must be answered
  // within the bound of the Retry without waiting for the re-issue's answer
  task dir_retry_in_snoop_s2();
    for (int offset = -8; offset <= -1; offset++) begin
      for (int variant = 0; variant < 2 && !env.stopped; variant++) begin
        grant_in_snoop_case(3, offset, (variant == 0) ? SNP_INV : SNP_SHARED);
      end
    end
  endtask

  task grant_in_snoop_case(int kind, int offset, h2d_snp_op_e op);
    line_addr_t line;
    line_data_t images[$];
    bit writes[$];
    int unsigned serials[$];
    link_request_t request;
    snoop_answer_t answer;
    line_data_t clean_value;
    longint due;
    longint presented;
    bit retried;
    string where;
    where = $sformatf("snoop %0d cycles after the response, kind %0d, op %0d", offset, kind, op);
    line = fresh_line();
    retried = kind inside {1, 3};
    if (kind != 2) begin
      bring_in(line, MESI_S);
    end
    home.hold_line[line] = 1'b1;
    home.force_choice(line, retried ? CHOICE_RETRY : CHOICE_M);
    images.push_back(model.current(line));
    clean_value = home.memory_of(line);
    serials.push_back(sequence_store(line, images, writes, some_words(), 0));
    serials.push_back(sequence_load(line, images, writes, 1));
    env.wait_sent(line, (kind != 2) ? DREQ_UPGRADE : DREQ_RD_OWN, 0, request);
    wait_accepted();
    home.beat_spread = 0;
    home.forced_delay[line] = 12;
    home.hold_line[line] = 1'b0;
    wait_due(request.tag, 1'b0, due);
    if (kind == 3) begin
      home.forced_delay[line] = 60;
    end
    wait_until(due + offset - 1, where);
    presented = env.cycle + 1;
    // a Retry meets a held snoop only when the home sends one while its GrantPending snoop is
    // out (the gen has wrapped), so the snoop names the request's own tag
    if (retried) begin
      home.defer_retry_percent = 100;
      snooper.submit_forced(op, line, 1'b1, request.tag);
    end else begin
      snooper.submit(op, line);
    end
    if (retried) begin
      fork
        keep_retry_release(request.tag, line, presented);
      join_none
    end
    env.wait_answer(line, 0, answer);
    sea_bank_log::info($sformatf(
                       "%s: held %0d, answered %0d after %0d cycles",
                       where,
                       answer.held,
                       answer.rsp.op,
                       answer.latency
                       ));
    check(answer.snp.grant_pending, $sformatf("%s: snoop was not sent GrantPending", where));
    if (retried) begin
      // the re-issued Upgrade may be granted before the snoop, which is then held for it
      check(answer.rsp.op == ((op == SNP_INV) ? SRSP_I : SRSP_S) || (granted_since(
            request.tag, presented - 20, answer.cycle
            ) && answer.rsp.op == ((op == SNP_INV) ? SRSP_I_FWD_M : SRSP_S_FWD_M)), $sformatf(
            "%s: snoop released by Retry answered %0d, not from the S copy", where, answer.rsp.op));
    end else begin
      check(answer.rsp.op == ((op == SNP_INV) ? SRSP_I_FWD_M : SRSP_S_FWD_M), $sformatf(
            "%s: snoop after GrantM answered %0d without the store's data", where, answer.rsp.op));
    end
    wait_all(serials);
    check_snoop_place(line, answer, clean_value, images, writes, presented, where);
    home.forced_delay.delete(line);
    home.defer_retry_percent = 0;
    restore_home();
    check_final_image(line, where);
  endtask

  function bit granted_since(link_tag_t tag, longint first, longint last);
    foreach (home.delivered[i]) begin
      if (home.delivered[i].rsp.tag == tag && home.delivered[i].rsp.op == HRSP_GRANT_M &&
          home.delivered[i].cycle >= first && home.delivered[i].cycle <= last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the home model drops a request's release mark when the request is sent again after Retry,
  // but a snoop that arrived before the Retry is released by it and counts its bound from it (home
  // obligations of the interface specification), so the mark is put back until it is answered
  task keep_retry_release(link_tag_t tag, line_addr_t line, longint presented);
    longint retry_cycle;
    retry_cycle = -1;
    while (!env.stopped && !snooper_answered(
        line
    )) begin
      if (retry_cycle < 0) begin
        foreach (home.delivered[i]) begin
          if (home.delivered[i].rsp.tag == tag && home.delivered[i].rsp.op == HRSP_RETRY &&
              home.delivered[i].cycle >= presented - 20) begin
            retry_cycle = home.delivered[i].cycle;
          end
        end
      end
      if (retry_cycle > presented && !home.released.exists(int'(tag))) begin
        home.released[int'(tag)] = retry_cycle;
      end
      env.wait_cycles(1);
    end
  endtask

  function bit snooper_answered(line_addr_t line);
    snoop_answer_t found;
    return snooper.find_answer(line, 0, found);
  endfunction

  // DR-23: four misses to one empty set in consecutive cycles, the first right after the sweep.
  // each must reserve its own way, so all four lines stay resident
  task dir_set_misses_after_reset();
    int unsigned used_sets[$];
    for (int round = 0; round < 12 && !env.stopped; round++) begin
      int unsigned set;
      line_addr_t lines[$];
      int unsigned serials[$];
      bit stores;
      string where;
      if (round == 0) begin
        set = 0;
      end else begin
        do begin
          set = $urandom_range(settings.sets - 1);
        end while (set inside {used_sets});
      end
      used_sets.push_back(set);
      stores = round % 2 != 0;
      where  = $sformatf("round %0d, set %0d", round, set);
      for (int i = 0; i < 4; i++) begin
        lines.push_back(fresh_line(set));
        home.force_choice(lines[i], stores ? CHOICE_M : CHOICE_E);
      end
      for (int i = 0; i < 4; i++) begin
        int port;
        port = (round % 4 < 2) ? i : 0;
        if (stores || (round >= 6 && i % 2 == 0)) begin
          serials.push_back(env.store(lines[i], random_line(), '1, 0, port));
        end else begin
          serials.push_back(env.load(lines[i], 0, port));
        end
      end
      wait_all(serials);
      env.wait_idle();
      foreach (lines[i]) begin
        env.wait_done(env.load(lines[i], 0, i % 4));
      end
      env.wait_idle();
      foreach (lines[i]) begin
        snoop_answer_t answer;
        expect_line_requests(lines[i], 1, $sformatf("%s, line %0d read back", where, i));
        snooper.submit(SNP_SHARED, lines[i]);
        env.wait_answer(lines[i], 0, answer);
        check(answer.rsp.op != SRSP_I, $sformatf(
              "%s: line %0d of four misses to one set is not resident", where, i));
      end
      env.wait_idle();
    end
  endtask

  // DR-23: a snoop of a resident line and a store to it presented from 3 cycles before the
  // snoop to 5 after it, so the store reaches s0 two cycles behind the snoop in one of them
  task dir_snoop_then_store();
    for (int offset = -3; offset <= 5; offset++) begin
      for (int variant = 0; variant < 4 && !env.stopped; variant++) begin
        line_addr_t line;
        line_data_t images[$];
        bit writes[$];
        int unsigned serials[$];
        snoop_answer_t answer;
        line_data_t clean_value;
        longint start;
        longint presented;
        h2d_snp_op_e op;
        string where;
        op = (variant < 2) ? SNP_INV : SNP_SHARED;
        where = $sformatf("store %0d cycles after the snoop, variant %0d", offset, variant);
        line = fresh_line();
        bring_in(line, (variant % 2 == 0) ? MESI_E : MESI_M);
        env.wait_idle();
        home.force_choice(line, CHOICE_M);
        images.push_back(model.current(line));
        clean_value = home.memory_of(line);
        start = env.cycle;
        for (int step = -3; step <= 5; step++) begin
          if (step == 0) begin
            presented = env.cycle + 1;
            snooper.submit(op, line);
          end
          if (step == offset) begin
            serials.push_back(sequence_store(line, images, writes, some_words(), variant % 4));
            serials.push_back(sequence_load(line, images, writes, variant % 4));
          end
          env.wait_cycles(1);
        end
        env.wait_answer(line, 0, answer);
        wait_all(serials);
        check_snoop_place(line, answer, clean_value, images, writes, presented, where);
        check_final_image(line, where);
      end
    end
  endtask

  // DR-24: a store and then a load to one filling line from one port while the wait buffer has
  // one entry left, or none for the load. a held line's waiters fill the rest of the buffer, and
  // their grant arrives from 8 cycles before the store is presented to 8 after it
  task dir_wait_last_entry();
    int unsigned waits;
    waits = settings.mshrs_per_bank + 8;
    for (int round = 0; round < 3; round++) begin
      for (int offset = -8; offset <= 8; offset++) begin
        if (env.stopped) return;
        wait_last_entry_case(waits - 4 + round, offset, (offset % 3 == 0) ? CHOICE_S : CHOICE_M);
      end
    end
  endtask

  task wait_last_entry_case(int unsigned fillers, int offset, grant_choice_e choice);
    line_addr_t filling;
    line_addr_t held;
    int unsigned serials[$];
    link_request_t request;
    int unsigned store_serial;
    int unsigned load_serial;
    longint due;
    string where;
    where = $sformatf("%0d waiters of another line, their grant %0d cycles after the store",
                      fillers, offset + 1);
    filling = fresh_line();
    held = fresh_line();
    home.hold_line[filling] = 1'b1;
    home.hold_line[held] = 1'b1;
    home.force_choice(filling, choice);
    home.force_choice(held, CHOICE_E);
    serials.push_back(env.load(filling, 0, 0));
    for (int unsigned i = 0; i < fillers; i++) begin
      serials.push_back(env.load(held, 0, 1 + i % 3));
    end
    env.wait_sent(filling, DREQ_RD_SHARED, 0, request);
    env.wait_sent(held, DREQ_RD_SHARED, 0, request);
    wait_accepted();

    home.beat_spread = 0;
    home.forced_delay[held] = 12;
    home.hold_line[held] = 1'b0;
    wait_due(request.tag, 1'b0, due);
    wait_until(due - offset - 2, where);
    store_serial = env.store(filling, random_line(), some_words(), 0, 0);
    load_serial  = env.load(filling, 0, 0);
    serials.push_back(store_serial);
    serials.push_back(load_serial);
    env.wait_cycles(30);
    home.hold_line[filling] = 1'b0;
    wait_all(serials);
    sea_bank_log::info($sformatf(
                       "%s: store accepted %0d and load %0d cycles after the grant",
                       where,
                       model.accept_cycles[store_serial] - due,
                       model.accept_cycles[load_serial] - due
                       ));
    env.wait_idle();
    home.forced_delay.delete(held);
    restore_home();
    env.wait_done(env.load(filling));
  endtask

  // DR-26: ops read a set whose tag entry carries an injected error, back to back; the error
  // is logged once. kind 0 is a single-bit error, kind 1 a double-bit error in the first copy,
  // kind 2 a double-bit error in both copies
  task dir_tag_error_twice();
    for (int round = 0; round < 30 && !env.stopped; round++) begin
      tag_error_case(round % 3, (round / 3) % 5, round / 15);
    end
  endtask

  task tag_error_case(int kind, int pattern, int unsigned gap);
    line_addr_t line;
    line_addr_t other;
    int unsigned serials[$];
    err_type_e expected;
    int unsigned found;
    int unsigned misses;
    string where;
    where = $sformatf("tag error kind %0d, pattern %0d, gap %0d", kind, pattern, gap);
    line  = fresh_line();
    other = fresh_line(settings.set_of(line));
    bring_in(other, MESI_E);
    bring_in(line, MESI_E);
    env.inject(INJ_TAG, 2, 5, kind != 0, kind == 2, 0);
    env.wait_done(env.store(line, random_line(), word_mask(3)));
    env.wait_injected();
    env.wait_idle();
    expected = (kind == 2) ? ERR_TAG_UE : ERR_TAG_CE;
    // both copies lost: the line's dirty data is gone with its address
    if (kind == 2) begin
      model.mutate(line, home.memory_of(line));
      home.force_choice(line, CHOICE_E);
    end
    misses = home.count_sent(line, DREQ_RD_SHARED);

    case (pattern)
      0: begin
        serials.push_back(env.load(line, 0, 0));
        serials.push_back(env.load(line, gap, 1));
      end
      1: begin
        serials.push_back(env.load(line, 0, 0));
        serials.push_back(env.load(other, gap, 1));
      end
      2: begin
        serials.push_back(env.load(other, 0, 0));
        serials.push_back(env.load(line, gap, 1));
      end
      3: begin
        serials.push_back(env.store(other, random_line(), '1, 0, 0));
        serials.push_back(env.load(line, gap, 1));
        serials.push_back(env.load(other, gap, 2));
      end
      default: begin
        serials.push_back(env.load(line, 0, 0));
        serials.push_back(env.store(line, random_line(), word_mask(7), gap, 1));
        serials.push_back(env.load(other, gap, 2));
        serials.push_back(env.load(line, gap, 3));
      end
    endcase
    wait_all(serials);
    env.wait_idle();

    found = 0;
    for (int i = env.error_events.size() - 1; i >= 0; i--) begin
      if (env.error_events[i].report.kind inside {ERR_TAG_CE, ERR_TAG_UE}) begin
        check(env.error_events[i].report.kind == expected, $sformatf(
              "%s: tag error logged as type %0d, expected %0d",
              where,
              env.error_events[i].report.kind,
              expected
              ));
        found++;
        env.error_events.delete(i);
      end
    end
    check(found == 1, $sformatf("%s: %0d tag errors logged for one injection", where, found));
    if (kind == 2) begin
      check(home.count_sent(line, DREQ_RD_SHARED) + home.count_sent(line, DREQ_RD_OWN) > misses,
            $sformatf("%s: the line of a lost tag did not miss", where));
    end
    env.wait_done(env.load(line));
    env.wait_done(env.load(other));
    env.wait_idle();
  endtask
endclass
