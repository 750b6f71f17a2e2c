class sea_bank_tests;
  sea_bank_env env;
  sea_bank_settings settings;
  sea_bank_home home;
  sea_bank_model model;
  sea_bank_snooper snooper;
  int unsigned next_tag;
  int unsigned requests;

  function new(sea_bank_env env);
    this.env = env;
    settings = env.settings;
    home = env.home;
    model = env.model;
    snooper = env.snooper;
    next_tag = $urandom_range(4096, 1);
    requests = 3000;
  endfunction

  function bit known(string name);
    case (name)
      "sweep", "dir_basic", "dir_atomics", "dir_same_line_misses", "dir_secondary_miss",
      "dir_store_after_grant_s", "dir_eviction", "dir_snoop_victim", "dir_snoop_before_grant",
      "dir_snoop_stale_grant", "dir_retry", "dir_ecc_data", "dir_ecc_tag",
      "dir_same_line_replay", "dir_miss_after_snoop", "dir_upgrade_victim", "dir_grant_s_store_snoop", "dir_victim_waiters", "dir_victim_race",
      "dir_upgrade_race", "dir_stale_match", "dir_replay_after_grant_s", "dir_replay_ring_order",
      "dir_fill_livelock", "dir_parked_snoop_order", "rnd_bank":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task run(string name);
    if (name != "sweep") begin
      env.wait_sweep();
    end
    case (name)
      "sweep": sweep();
      "dir_basic": dir_basic();
      "dir_atomics": dir_atomics();
      "dir_same_line_misses": dir_same_line_misses();
      "dir_secondary_miss": dir_secondary_miss();
      "dir_store_after_grant_s": dir_store_after_grant_s();
      "dir_eviction": dir_eviction();
      "dir_snoop_victim": dir_snoop_victim();
      "dir_snoop_before_grant": dir_snoop_before_grant();
      "dir_snoop_stale_grant": dir_snoop_stale_grant();
      "dir_retry": dir_retry();
      "dir_miss_after_snoop": dir_miss_after_snoop();
      "dir_upgrade_victim": dir_upgrade_victim();
      "dir_grant_s_store_snoop": dir_grant_s_store_snoop();
      "dir_victim_waiters": dir_victim_waiters();
      "dir_victim_race": dir_victim_race();
      "dir_upgrade_race": dir_upgrade_race();
      "dir_ecc_data": dir_ecc_data();
      "dir_ecc_tag": dir_ecc_tag();
      "dir_same_line_replay": dir_same_line_replay();
      "dir_stale_match": dir_stale_match();
      "dir_replay_after_grant_s": dir_replay_after_grant_s();
      "dir_replay_ring_order": dir_replay_ring_order();
      "dir_fill_livelock": dir_fill_livelock();
      "dir_parked_snoop_order": dir_parked_snoop_order();
      "rnd_bank": rnd_bank();
      default: sea_bank_log::error($sformatf("no test named %s", name));
    endcase
    env.wait_idle();
  endtask

  // lines
  function line_addr_t fresh_line(int set = -1);
    int unsigned chosen_set;
    chosen_set = (set >= 0) ? set : $urandom_range(settings.sets - 1);
    next_tag += 7;
    return settings.line_of(chosen_set, longint'(next_tag));
  endfunction

  function void check(bit condition, string text);
    if (!condition) begin
      sea_bank_log::error(text);
    end
  endfunction

  function void expect_sent(line_addr_t line, d2h_req_op_e op, int unsigned count, string where);
    int unsigned seen;
    seen = home.count_sent(line, op);
    check(seen == count, $sformatf(
          "%s: %0d link requests op %0d for line %h, expected %0d", where, seen, op, line, count));
  endfunction

  function void expect_line_requests(line_addr_t line, int unsigned count, string where);
    int unsigned seen;
    seen = home.count_line(line);
    check(seen == count, $sformatf(
          "%s: %0d link messages for line %h, expected %0d", where, seen, line, count));
  endfunction

  task expect_answer(line_addr_t line, int unsigned nth, d2h_snprsp_op_e op, string where,
                     output snoop_answer_t found);
    env.wait_answer(line, nth, found);
    check(found.rsp.op == op, $sformatf(
          "%s: snoop of line %h answered %0d, expected %0d", where, line, found.rsp.op, op));
  endtask

  // bring a fresh line in with a load (S or E) or a full-line store (M)
  task bring_in(line_addr_t line, mesi_e state);
    int unsigned serial;
    case (state)
      MESI_S: begin
        home.force_choice(line, CHOICE_S);
        serial = env.load(line);
      end
      MESI_E: begin
        home.force_choice(line, CHOICE_E);
        serial = env.load(line);
      end
      default: begin
        home.force_choice(line, CHOICE_M);
        serial = env.store(line, random_line(), '1);
      end
    endcase
    env.wait_done(serial);
  endtask

  task sweep();
    int unsigned serial;
    longint limit;
    serial = env.load(fresh_line());
    limit  = longint'(settings.sets) + 16;
    while (!env.swept && env.cycle - env.reset_release_cycle <= limit) begin
      env.wait_cycles(1);
    end
    check(env.swept, $sformatf("sweep_done not raised within %0d cycles of reset", limit));
    check(env.sweep_done_cycle - env.reset_release_cycle >= longint'(settings.sets), $sformatf(
          "sweep_done after %0d cycles, before %0d sets could be written",
          env.sweep_done_cycle - env.reset_release_cycle,
          settings.sets
          ));
    env.wait_cycles(2);
    check(env.ctrl_vif.sweep_set == settings.sets, $sformatf(
          "sweep_set reads %0d after the sweep, expected %0d sets",
          env.ctrl_vif.sweep_set,
          settings.sets
          ));
    env.wait_done(serial);
    check(model.accept_cycles.exists(serial
          ) && model.accept_cycles[serial] > env.sweep_done_cycle - 1,
          "first request accepted before sweep_done");
  endtask

  task dir_basic();
    line_addr_t line_e;
    line_addr_t line_s;
    line_addr_t line_m;
    line_addr_t line_w;
    int unsigned serial;
    snoop_answer_t answer;
    link_request_t upgrade;
    longint granted;
    line_e = fresh_line();
    line_s = fresh_line();
    line_m = fresh_line();
    line_w = fresh_line();

    // load miss, GrantE, then a store hit needs no link message
    bring_in(line_e, MESI_E);
    expect_sent(line_e, DREQ_RD_SHARED, 1, "load miss");
    serial = env.store(line_e, random_line(), byte_mask_t'({$urandom(), $urandom()}));
    env.wait_done(serial);
    env.wait_done(env.load(line_e));
    expect_line_requests(line_e, 1, "store to E");

    // GrantS, then a store sends Upgrade and completes after GrantM
    bring_in(line_s, MESI_S);
    serial = env.store(line_s, random_line(), word_mask(3));
    env.wait_done(serial);
    env.wait_done(env.load(line_s));
    expect_sent(line_s, DREQ_RD_SHARED, 1, "load miss");
    expect_sent(line_s, DREQ_UPGRADE, 1, "store to S");
    if (home.find_sent(line_s, DREQ_UPGRADE, 0, upgrade)) begin
      check(home.find_delivery(upgrade.tag, HRSP_GRANT_M, granted
            ) && model.done_cycles[serial] > granted, "store to S completed before its GrantM");
    end

    // store misses: GrantM and GrantE with data
    bring_in(line_m, MESI_M);
    expect_sent(line_m, DREQ_RD_OWN, 1, "store miss");
    home.force_choice(line_w, CHOICE_E);
    serial = env.store(line_w, random_line(), byte_mask_t'({$urandom(), $urandom()}) | 64'h1);
    env.wait_done(serial);
    expect_sent(line_w, DREQ_RD_OWN, 1, "store miss");
    env.wait_done(env.load(line_m));
    env.wait_done(env.load(line_w));

    // snoops on M, S and E copies
    snooper.submit(SNP_SHARED, line_e);
    expect_answer(line_e, 0, SRSP_S_FWD_M, "SnpShared on M", answer);
    snooper.submit(SNP_INV, line_e);
    expect_answer(line_e, 1, SRSP_I, "SnpInv on S", answer);
    snooper.submit(SNP_INV, line_m);
    expect_answer(line_m, 0, SRSP_I_FWD_M, "SnpInv on M", answer);
    snooper.submit(SNP_SHARED, line_w);
    expect_answer(line_w, 0, SRSP_S_FWD_M, "SnpShared on M", answer);
    snooper.submit(SNP_SHARED, line_s);
    expect_answer(line_s, 0, SRSP_S_FWD_M, "SnpShared on M after Upgrade", answer);
    env.wait_idle();

    // the invalidated line misses again, the shared one hits
    env.wait_done(env.load(line_e));
    env.wait_done(env.load(line_w));
    expect_sent(line_e, DREQ_RD_SHARED, 2, "load after SnpInv");
    expect_line_requests(line_w, 1, "load of S copy");

    // a clean E line answers SnpShared with RspS
    line_e = fresh_line();
    bring_in(line_e, MESI_E);
    snooper.submit(SNP_SHARED, line_e);
    expect_answer(line_e, 0, SRSP_S, "SnpShared on E", answer);
    snooper.submit(SNP_INV, line_e);
    expect_answer(line_e, 1, SRSP_I, "SnpInv on S", answer);
  endtask

  function logic [63:0] value_at(line_addr_t line, int unsigned offset, bit wide);
    line_data_t image;
    logic [63:0] value;
    image = model.current(line);
    value = '0;
    for (int b = 0; b < (wide ? 8 : 4); b++) begin
      value[b*8+:8] = image[(offset+b)*8+:8];
    end
    return value;
  endfunction

  function int unsigned atomic_offset(bit wide);
    int unsigned choice;
    choice = $urandom_range(3);
    if (choice == 0) begin
      return wide ? 56 : 60;
    end
    return wide ? 8 * $urandom_range(7) : 4 * $urandom_range(15);
  endfunction

  task one_atomic(line_addr_t line, amo_op_e op, bit wide, bit compare_equal);
    int unsigned offset;
    logic [63:0] compare;
    offset  = atomic_offset(wide);
    compare = value_at(line, offset, wide);
    if (!compare_equal) begin
      compare = compare ^ 64'h1;
    end
    env.wait_done(env.atomic(line, op, wide, offset, {$urandom(), $urandom()}, compare));
  endtask

  task dir_atomics();
    for (int kind = 0; kind < 4; kind++) begin
      for (int wide = 0; wide < 2; wide++) begin
        amo_op_e op;
        bit equal;
        line_addr_t line_miss;
        line_addr_t line_e;
        line_addr_t line_s;
        op = (kind == 0) ? AMO_ADD : (kind == 1) ? AMO_SWAP : AMO_CAS;
        equal = kind != 3;
        line_miss = fresh_line();
        line_e = fresh_line();
        line_s = fresh_line();

        // miss, then hit on M
        home.force_choice(line_miss, (wide != 0) ? CHOICE_E : CHOICE_M);
        one_atomic(line_miss, op, wide[0], equal);
        one_atomic(line_miss, op, wide[0], equal);
        expect_sent(line_miss, DREQ_RD_OWN, 1, "atomic miss");
        expect_line_requests(line_miss, 1, "atomic hit on M");

        // hit on E
        bring_in(line_e, MESI_E);
        one_atomic(line_e, op, wide[0], equal);
        expect_line_requests(line_e, 1, "atomic hit on E");

        // hit on S asks for ownership, a failing compare-swap too
        bring_in(line_s, MESI_S);
        one_atomic(line_s, op, wide[0], equal);
        expect_sent(line_s, DREQ_UPGRADE, 1, "atomic on S");
        env.wait_done(env.load(line_miss));
        env.wait_done(env.load(line_s));
      end
    end
  endtask

  task dir_same_line_misses();
    for (int round = 0; round < 5; round++) begin
      line_addr_t line;
      line_addr_t other;
      line = fresh_line();
      home.hold_line[line] = 1'b1;
      home.force_choice(line, CHOICE_E);
      case (round)
        0: begin
          void'(env.load(line, 0, 0));
          void'(env.load(line, 0, 1));
        end
        1: begin
          void'(env.load(line, 0, 0));
          void'(env.store(line, random_line(), word_mask(1), 0, 1));
        end
        2: begin
          void'(env.store(line, random_line(), word_mask(2), 0, 0));
          void'(env.load(line, 0, 1));
          void'(env.atomic(line, AMO_ADD, 1'b1, 16, 64'd5, 64'd0, 0, 2));
        end
        3: begin
          void'(env.atomic(line, AMO_SWAP, 1'b0, 4, 64'd9, 64'd0, 0, 0));
          void'(env.atomic(line, AMO_ADD, 1'b0, 4, 64'd1, 64'd0, 0, 1));
          void'(env.load(line, 0, 2));
          void'(env.store(line, random_line(), '1, 0, 3));
        end
        default: begin
          // two lines of one set, one cycle apart, are two misses
          other = fresh_line(settings.set_of(line));
          home.force_choice(other, CHOICE_E);
          void'(env.load(line, 0, 0));
          void'(env.load(other, 0, 1));
          void'(env.load(line, 0, 2));
          void'(env.load(other, 0, 3));
        end
      endcase
      env.wait_cycles(80);
      expect_line_requests(line, 1, $sformatf("round %0d, misses outstanding", round));
      home.hold_line[line] = 1'b0;
      env.wait_idle();
      expect_line_requests(line, 1, $sformatf("round %0d", round));
      if (round == 4) begin
        expect_line_requests(other, 1, "second line of the set");
      end
    end
  endtask

  task dir_secondary_miss();
    line_addr_t line;
    line_data_t data;
    int unsigned serials[$];
    logic [31:0] known_word;

    // waiters behind a store miss, all performed by one GrantM in arrival order
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_M);
    data = random_line();
    known_word = data[32+:32];
    serials.push_back(env.store(line, data, word_mask(0) | word_mask(1), 0, 0));
    serials.push_back(env.load(line, 0, 1));
    serials.push_back(env.store(line, random_line(), 64'h0000_0000_00f0_0f00, 0, 2));
    serials.push_back(env.atomic(line, AMO_ADD, 1'b1, 8, {$urandom(), $urandom()}, 64'd0, 0, 3));
    serials.push_back(env.load(line, 0, 0));
    serials.push_back(env.atomic(line, AMO_CAS, 1'b0, 4, 64'h1234_5678, {32'd0, known_word}, 0, 1));
    serials.push_back(env.atomic(line, AMO_SWAP, 1'b0, 60, 64'h5555_aaaa, 64'd0, 0, 2));
    serials.push_back(env.store(line, random_line(), 64'hff00_0000_0000_0000, 0, 3));
    serials.push_back(env.load(line, 0, 0));
    env.wait_cycles(60);
    foreach (serials[i]) begin
      check(!model.done(serials[i]), "a waiter completed before its line was granted");
    end
    expect_line_requests(line, 1, "store miss with waiters");
    home.hold_line[line] = 1'b0;
    env.wait_idle();
    expect_line_requests(line, 1, "store miss with waiters");

    // waiters behind a load miss, all satisfied by GrantE
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_E);
    void'(env.load(line, 0, 0));
    void'(env.store(line, random_line(), word_mask(7), 0, 1));
    void'(env.load(line, 0, 2));
    void'(env.atomic(line, AMO_ADD, 1'b0, 28, 64'd3, 64'd0, 0, 3));
    void'(env.store(line, random_line(), 64'h0101_0101_0101_0101, 0, 0));
    void'(env.load(line, 0, 1));
    env.wait_cycles(40);
    home.hold_line[line] = 1'b0;
    env.wait_idle();
    expect_line_requests(line, 1, "load miss with waiters");
  endtask

  task dir_store_after_grant_s();
    line_addr_t line;
    int unsigned load_first;
    int unsigned store_serial;
    int unsigned atomic_serial;
    link_request_t upgrade;
    longint granted;
    snoop_answer_t answer;

    // the grant satisfies the load; the store and everything behind it replay with Upgrade
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_S);
    load_first   = env.load(line, 0, 0);
    store_serial = env.store(line, random_line(), word_mask(4) | word_mask(9), 0, 1);
    void'(env.load(line, 0, 2));
    atomic_serial = env.atomic(line, AMO_ADD, 1'b1, 40, 64'd77, 64'd0, 0, 3);
    env.wait_cycles(30);
    home.forced_delay[line] = 20;
    home.hold_line[line] = 1'b0;
    env.wait_sent(line, DREQ_UPGRADE, 0, upgrade);
    env.wait_idle();
    expect_sent(line, DREQ_RD_SHARED, 1, "load miss");
    expect_sent(line, DREQ_UPGRADE, 1, "store after GrantS");
    expect_line_requests(line, 2, "store after GrantS");
    if (home.find_delivery(upgrade.tag, HRSP_GRANT_M, granted)) begin
      check(model.done_cycles[store_serial] > granted,
            "store behind GrantS completed before the GrantM of its Upgrade arrived");
      check(model.done_cycles[atomic_serial] > granted,
            "atomic behind GrantS completed before the GrantM of its Upgrade arrived");
    end else begin
      sea_bank_log::error("Upgrade was not granted");
    end
    check(model.done(load_first), "load satisfied by GrantS not done");

    // an Upgrade whose S copy is snooped away is granted M with data
    line = fresh_line();
    bring_in(line, MESI_S);
    home.hold_line[line] = 1'b1;
    store_serial = env.store(line, random_line(), word_mask(0), 0, 0);
    env.wait_sent(line, DREQ_UPGRADE, 0, upgrade);
    snooper.submit(SNP_INV, line);
    expect_answer(line, 0, SRSP_I, "SnpInv on S with Upgrade outstanding", answer);
    home.hold_line[line] = 1'b0;
    env.wait_done(store_serial);
    check(home.find_delivery(upgrade.tag, HRSP_GRANT_M, granted), "Upgrade not granted");
    foreach (home.delivered[i]) begin
      if (home.delivered[i].rsp.tag == upgrade.tag && home.delivered[i].rsp.op == HRSP_GRANT_M) begin
        check(home.delivered[i].rsp.with_data, "home granted the invalidated Upgrade without data");
      end
    end
    env.wait_done(env.load(line));
    expect_line_requests(line, 2, "Upgrade after SnpInv");
  endtask

  task dir_eviction();
    int unsigned set;
    line_addr_t lines[$];
    int unsigned present;
    int unsigned evicts;
    set = $urandom_range(settings.sets - 1);
    settings.lines_of_set(set, 2 * settings.ways, lines);

    // fill the set, even lines dirty and odd lines clean
    for (int i = 0; i < int'(settings.ways); i++) begin
      bring_in(lines[i], (i % 2 == 0) ? MESI_M : ((i % 4 == 1) ? MESI_E : MESI_S));
    end
    env.wait_idle();
    for (int i = int'(settings.ways); i < lines.size(); i++) begin
      home.force_choice(lines[i], CHOICE_E);
      void'(env.load(lines[i], $urandom_range(3)));
    end
    env.wait_idle();

    evicts = 0;
    for (int i = 0; i < int'(settings.ways); i++) begin
      int unsigned dirty_evicts;
      dirty_evicts = home.count_sent(lines[i], DREQ_DIRTY_EVICT);
      evicts += dirty_evicts;
      if (i % 2 != 0) begin
        check(dirty_evicts == 0, $sformatf("clean line %h was written back", lines[i]));
        expect_line_requests(lines[i], 1, "clean line");
      end else begin
        check(dirty_evicts <= 1, $sformatf(
              "dirty line %h written back %0d times", lines[i], dirty_evicts));
      end
    end
    check(evicts > 0, "no dirty line was evicted by filling its set twice over");

    // which lines are left: never more than the ways, dirty ones still dirty
    present = 0;
    foreach (lines[i]) begin
      snoop_answer_t answer;
      snooper.submit(SNP_SHARED, lines[i]);
      env.wait_answer(lines[i], 0, answer);
      if (answer.rsp.op != SRSP_I) begin
        present++;
      end
      if (i < int'(settings.ways) && i % 2 == 0) begin
        if (home.count_sent(lines[i], DREQ_DIRTY_EVICT) == 0) begin
          check(answer.rsp.op == SRSP_S_FWD_M, $sformatf(
                "dirty line %h neither written back nor forwarded (answer %0d)",
                lines[i],
                answer.rsp.op
                ));
        end else begin
          check(answer.rsp.op == SRSP_I, $sformatf(
                "line %h written back but answered %0d", lines[i], answer.rsp.op));
        end
      end
    end
    check(present <= settings.ways, $sformatf(
          "%0d lines of one set present in %0d ways", present, settings.ways));
    foreach (lines[i]) begin
      void'(env.load(lines[i], $urandom_range(2)));
    end
  endtask

  task dir_snoop_victim();
    int unsigned set;
    line_addr_t lines[$];
    line_addr_t victims[2];
    int unsigned load_serial;
    snoop_answer_t answer;
    line_data_t expected;
    int unsigned extra;
    set = $urandom_range(settings.sets - 1);
    settings.lines_of_set(set, 4 * settings.ways + 2, lines);
    victims[0] = lines[0];
    victims[1] = lines[1];
    bring_in(victims[0], MESI_M);
    bring_in(victims[1], MESI_M);
    home.hold_ack[victims[0]] = 1'b1;
    home.hold_ack[victims[1]] = 1'b1;
    extra = 2;
    while ((home.count_sent(
        victims[0], DREQ_DIRTY_EVICT
    ) == 0 || home.count_sent(
        victims[1], DREQ_DIRTY_EVICT
    ) == 0) && extra < lines.size()) begin
      home.force_choice(lines[extra], CHOICE_E);
      env.wait_done(env.load(lines[extra]));
      extra++;
    end
    check(home.count_sent(victims[0], DREQ_DIRTY_EVICT) == 1 && home.count_sent(
          victims[1], DREQ_DIRTY_EVICT) == 1, "dirty lines were not evicted by filling their set");

    // both writebacks wait for WbAck; snoops take the data from the victim entries
    expected = model.current(victims[0]);
    snooper.submit(SNP_INV, victims[0]);
    expect_answer(victims[0], 0, SRSP_I_FWD_M, "SnpInv on a victim entry", answer);
    check(answer.data == expected && !answer.poison, "victim entry forwarded wrong data");
    expected = model.current(victims[1]);
    snooper.submit(SNP_SHARED, victims[1]);
    expect_answer(victims[1], 0, SRSP_I_FWD_M, "SnpShared on a victim entry", answer);
    check(answer.data == expected && !answer.poison, "victim entry forwarded wrong data");

    // a load of a victim line waits for the WbAck
    load_serial = env.load(victims[0]);
    env.wait_cycles(60);
    expect_sent(victims[0], DREQ_RD_SHARED, 0, "load while the writeback waits");
    check(!model.done(load_serial), "load of a line in the victim buffer completed before WbAck");
    home.release_acks(victims[0]);
    home.release_acks(victims[1]);
    env.wait_idle();
    env.wait_done(env.load(victims[1]));
  endtask

  task held_snoop_case(mesi_e grant_state, h2d_snp_op_e op, d2h_snprsp_op_e expected_answer,
                       bit with_store, int unsigned spread);
    line_addr_t line;
    link_request_t request;
    snoop_answer_t answer;
    int unsigned first;
    int unsigned first_index;
    line_data_t images[$];
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(
        line, (grant_state == MESI_S) ? CHOICE_S : (grant_state == MESI_E) ? CHOICE_E : CHOICE_M);
    if (with_store) begin
      first = env.store(line, random_line(), word_mask(2) | word_mask(13), 0, 0);
      void'(env.load(line, 0, 1));
      void'(env.atomic(line, AMO_ADD, 1'b0, 8, 64'd1, 64'd0, 0, 2));
    end else begin
      first = env.load(line, 0, 0);
    end
    env.wait_sent(line, with_store ? DREQ_RD_OWN : DREQ_RD_SHARED, 0, request);
    while (!env.driver.idle_now() && !env.stopped) begin
      env.wait_cycles(1);
    end
    first_index = model.index_of[first];

    // the grant leaves the home first and is overtaken by the snoop
    images = {};
    for (int unsigned i = first_index; i <= model.count[line]; i++) begin
      images.push_back(model.image_after(line, i));
    end
    home.beat_spread = spread;
    home.forced_delay[line] = 25;
    home.hold_line[line] = 1'b0;
    env.wait_cycles(2);
    check(home.gp_valid.exists(line) && home.gp_valid[line] && home.gp_tag[line] == request.tag,
          "home did not record the grant it sent");
    snooper.submit(op, line);
    expect_answer(line, 0, expected_answer, "snoop before grant", answer);
    check(answer.snp.grant_pending && answer.held,
          "snoop was not sent as a held GrantPending snoop");
    if (answer.rsp.op inside {SRSP_I_FWD_M, SRSP_S_FWD_M}) begin
      bit found;
      found = 1'b0;
      foreach (images[i]) begin
        if (images[i] == answer.data) begin
          found = 1'b1;
        end
      end
      check(found, "held snoop forwarded data without the oldest waiter the grant satisfies");
    end
    env.wait_idle();
    home.beat_spread = 3;
  endtask

  task dir_snoop_before_grant();
    held_snoop_case(MESI_E, SNP_INV, SRSP_I, 1'b0, 3);
    held_snoop_case(MESI_S, SNP_SHARED, SRSP_S, 1'b0, 3);
    held_snoop_case(MESI_M, SNP_INV, SRSP_I_FWD_M, 1'b1, 3);
    held_snoop_case(MESI_E, SNP_SHARED, SRSP_S_FWD_M, 1'b1, 20);
    held_snoop_case(MESI_E, SNP_INV, SRSP_I, 1'b0, 20);
  endtask

  // a snoop that meets a GrantS whose oldest waiter is a store, held or just after the grant
  task grant_s_store_snoop(h2d_snp_op_e op, bit before_grant, int unsigned wait_after,
                           bit full_line);
    line_addr_t line;
    link_request_t request;
    snoop_answer_t answer;
    longint granted;
    int unsigned store_serial;
    int unsigned load_serial;
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_S);
    home.forced_delay[line] = 20;
    load_serial = env.load(line, 0, 0);
    store_serial = env.store(line, random_line(), full_line ? '1 : word_mask(11), 0, 1);
    void'(env.load(line, 0, 2));
    env.wait_sent(line, DREQ_RD_SHARED, 0, request);
    while (!env.driver.idle_now() && !env.stopped) begin
      env.wait_cycles(1);
    end
    home.hold_line[line] = 1'b0;
    if (before_grant) begin
      env.wait_cycles(2);
    end else begin
      while (!home.find_delivery(
          request.tag, HRSP_GRANT_S, granted
      ) && !env.stopped) begin
        env.wait_cycles(1);
      end
      env.wait_cycles(wait_after);
    end
    snooper.submit(op, line);
    env.wait_answer(line, 0, answer);
    env.wait_done(store_serial, 3000);
    check(model.done(load_serial), "load satisfied by GrantS not done");
    check(home.count_sent(line, DREQ_UPGRADE) + home.count_sent(line, DREQ_RD_OWN) >= 1,
          "store behind GrantS asked for no ownership");
    env.wait_idle();
  endtask

  // waiters held by a victim entry miss again after the WbAck
  task dir_victim_waiters();
    for (int round = 0; round < 4; round++) begin
      int unsigned set;
      line_addr_t  lines  [$];
      line_addr_t  victim;
      int unsigned serials[$];
      int unsigned extra;
      set = $urandom_range(settings.sets - 1);
      settings.lines_of_set(set, 3 * settings.ways + 1, lines);
      victim = lines[0];
      bring_in(victim, MESI_M);
      home.hold_ack[victim] = 1'b1;
      extra = 1;
      while (home.count_sent(
          victim, DREQ_DIRTY_EVICT
      ) == 0 && extra < lines.size()) begin
        home.force_choice(lines[extra], CHOICE_E);
        env.wait_done(env.load(lines[extra]));
        extra++;
      end
      check(home.count_sent(victim, DREQ_DIRTY_EVICT) == 1, "dirty line was not evicted");
      home.force_choice(victim, (round % 2 == 0) ? CHOICE_S : CHOICE_E);
      if (round < 2) begin
        serials.push_back(env.load(victim, 0, 0));
        serials.push_back(env.store(victim, random_line(), '1, 0, 1));
      end else begin
        serials.push_back(env.load(victim, 0, 0));
        serials.push_back(env.store(victim, random_line(), word_mask(round), 0, 1));
        serials.push_back(env.atomic(victim, AMO_ADD, 1'b0, 20, 64'd3, 64'd0, 0, 2));
        serials.push_back(env.load(victim, 0, 3));
      end
      env.wait_cycles(40);
      home.release_acks(victim);
      foreach (serials[i]) begin
        env.wait_done(serials[i], 3000);
      end
      env.wait_idle();
    end
  endtask

  // a load and a store to every line of a full set enter right behind the miss that evicts
  // one of them, so the victim's waiters are in the pipeline when it leaves
  task dir_victim_race();
    for (int round = 0; round < 6; round++) begin
      int unsigned set;
      line_addr_t lines[$];
      line_addr_t newcomer;
      set = $urandom_range(settings.sets - 1);
      settings.lines_of_set(set, settings.ways + 1, lines);
      for (int i = 0; i < int'(settings.ways); i++) begin
        bring_in(lines[i], MESI_M);
      end
      env.wait_idle();
      newcomer = lines[settings.ways];
      home.force_choice(newcomer, CHOICE_E);
      for (int i = 0; i < int'(settings.ways); i++) begin
        home.force_choice(lines[i], (round % 2 == 0) ? CHOICE_S : CHOICE_E);
      end
      void'(env.load(newcomer, 0, 0));
      for (int i = 0; i < int'(settings.ways); i++) begin
        void'(env.load(lines[i], 0, 1));
        void'(env.store(lines[i], random_line(), (round < 2) ? '1 : word_mask(i), 0, 2));
        if (round >= 4) begin
          void'(env.atomic(lines[i], AMO_ADD, 1'b1, 32, 64'd1, 64'd0, 0, 3));
        end
      end
      env.wait_idle();
      for (int i = 0; i < int'(settings.ways); i++) begin
        home.forced.delete(lines[i]);
      end
    end
  endtask

  // a store to the least recently used S line of a full set, next to a miss that picks
  // its victim in the same set
  task dir_upgrade_race();
    for (int round = 0; round < 12; round++) begin
      int unsigned set;
      line_addr_t lines[$];
      line_addr_t newcomer;
      int unsigned gap;
      set = $urandom_range(settings.sets - 1);
      settings.lines_of_set(set, settings.ways + 1, lines);
      bring_in(lines[0], MESI_S);
      for (int i = 1; i < int'(settings.ways); i++) begin
        bring_in(lines[i], (i % 2 == 0) ? MESI_E : MESI_S);
      end
      env.wait_idle();
      newcomer = lines[settings.ways];
      home.force_choice(newcomer, CHOICE_E);
      gap = round / 4;
      if (round % 2 == 0) begin
        void'(env.store(lines[0], random_line(), (round % 4 < 2) ? '1 : word_mask(5), 0, 0));
        void'(env.load(newcomer, gap, 1));
      end else begin
        void'(env.load(newcomer, 0, 1));
        void'(env.store(lines[0], random_line(), (round % 4 < 2) ? '1 : word_mask(5), gap, 0));
      end
      env.wait_idle();
      env.wait_done(env.load(lines[0]));
    end
  endtask

  task dir_grant_s_store_snoop();
    for (int variant = 0; variant < 16; variant++) begin
      grant_s_store_snoop((variant % 2 != 0) ? SNP_INV : SNP_SHARED, variant < 4,
                          (variant < 4) ? 0 : (variant - 4) / 2, variant % 4 >= 2);
    end
  endtask

  task dir_snoop_stale_grant();
    line_addr_t line;
    line_addr_t other;
    link_request_t first;
    link_request_t second;
    snoop_answer_t answer;
    line_addr_t lines[$];
    int unsigned set;

    // the named MSHR has been freed: answered at once
    line = fresh_line();
    bring_in(line, MESI_E);
    check(home.find_sent(line, DREQ_RD_SHARED, 0, first), "no request for the line");
    snooper.submit(SNP_SHARED, line);
    expect_answer(line, 0, SRSP_S, "GrantPending snoop naming a freed MSHR", answer);
    check(answer.snp.grant_pending && !answer.held, "snoop was not a stale GrantPending snoop");

    // the named MSHR now serves another line, whose request the home has not received
    line = fresh_line();
    bring_in(line, MESI_S);
    check(home.find_sent(line, DREQ_RD_SHARED, 0, first), "no request for the line");
    home.request_latency_min = 80;
    home.request_latency_max = 80;
    other = fresh_line();
    void'(env.load(other));
    env.wait_sent(other, DREQ_RD_SHARED, 0, second);
    snooper.submit(SNP_SHARED, line);
    expect_answer(line, 0, SRSP_S, "GrantPending snoop naming a reused MSHR", answer);
    check(answer.snp.grant_pending && answer.snp.grant_tag == first.tag && !answer.held,
          "snoop was not a stale GrantPending snoop");
    check(!model.done(env.driver.next_serial), "the other line completed before the snoop");
    home.request_latency_min = 0;
    home.request_latency_max = 0;
    env.wait_idle();

    // silent eviction and a new miss in flight: the snoop names the old gen
    set = $urandom_range(settings.sets - 1);
    settings.lines_of_set(set, 2 * settings.ways + 1, lines);
    line = lines[0];
    bring_in(line, MESI_E);
    check(home.find_sent(line, DREQ_RD_SHARED, 0, first), "no request for the line");
    for (int i = 1; i < lines.size(); i++) begin
      home.force_choice(lines[i], CHOICE_E);
      env.wait_done(env.load(lines[i]));
    end
    home.request_latency_min = 80;
    home.request_latency_max = 80;
    void'(env.load(line));
    env.wait_sent(line, DREQ_RD_SHARED, 1, second);
    snooper.submit_forced(SNP_INV, line, 1'b1, first.tag);
    expect_answer(line, 0, SRSP_I, "GrantPending snoop naming an old gen", answer);
    check(!answer.held, "snoop was held");
    home.request_latency_min = 0;
    home.request_latency_max = 0;
  endtask

  task dir_miss_after_snoop();
    line_addr_t line;
    snoop_answer_t answer;
    for (int round = 0; round < 6; round++) begin
      byte_mask_t mask;
      mask = (round % 2 == 0) ? '1 : word_mask(round);

      // a line snooped out of M, then written again
      line = fresh_line();
      bring_in(line, (round < 2) ? MESI_M : (round < 4) ? MESI_E : MESI_S);
      snooper.submit(SNP_INV, line);
      env.wait_answer(line, 0, answer);
      home.force_choice(line, (round % 3 == 0) ? CHOICE_M : CHOICE_E);
      env.wait_done(env.store(line, random_line(), mask));
      env.wait_done(env.load(line));
      expect_sent(line, DREQ_RD_OWN, (round < 2) ? 2 : 1, "store after SnpInv");

      // a store to an S line whose Upgrade is granted without data
      line = fresh_line();
      bring_in(line, MESI_S);
      env.wait_done(env.store(line, random_line(), mask));
      env.wait_done(env.load(line));
      expect_sent(line, DREQ_UPGRADE, 1, "store to S");
    end
  endtask

  task dir_upgrade_victim();
    int unsigned set;
    line_addr_t lines[$];
    link_request_t upgrade;
    int unsigned serial;
    set = $urandom_range(settings.sets - 1);
    settings.lines_of_set(set, 2 * settings.ways + 1, lines);

    // the S copy of a line with an Upgrade outstanding stays while its set fills
    bring_in(lines[0], MESI_S);
    home.hold_line[lines[0]] = 1'b1;
    serial = env.store(lines[0], random_line(), word_mask(8));
    env.wait_sent(lines[0], DREQ_UPGRADE, 0, upgrade);
    for (int i = 1; i < lines.size(); i++) begin
      home.force_choice(lines[i], CHOICE_E);
      env.wait_done(env.load(lines[i]));
    end
    home.hold_line[lines[0]] = 1'b0;
    env.wait_done(serial);
    env.wait_done(env.load(lines[0]));
  endtask

  task dir_retry();
    line_addr_t line;
    link_request_t first;
    link_request_t again;
    int unsigned serial;

    line = fresh_line();
    home.force_choice(line, CHOICE_RETRY);
    home.force_choice(line, CHOICE_E);
    env.wait_done(env.load(line));
    expect_sent(line, DREQ_RD_SHARED, 2, "RdShared after Retry");

    line = fresh_line();
    home.force_choice(line, CHOICE_RETRY);
    home.force_choice(line, CHOICE_RETRY);
    home.force_choice(line, CHOICE_M);
    serial = env.store(line, random_line(), word_mask(5));
    void'(env.load(line));
    env.wait_done(serial);
    expect_sent(line, DREQ_RD_OWN, 3, "RdOwn after two Retry");

    line = fresh_line();
    bring_in(line, MESI_S);
    home.force_choice(line, CHOICE_RETRY);
    home.force_choice(line, CHOICE_M);
    env.wait_done(env.atomic(line, AMO_ADD, 1'b1, 0, 64'd11, 64'd0));
    expect_sent(line, DREQ_UPGRADE, 2, "Upgrade after Retry");
    if (home.find_sent(
            line, DREQ_UPGRADE, 0, first
        ) && home.find_sent(
            line, DREQ_UPGRADE, 1, again
        )) begin
      check(first.tag == again.tag, "Upgrade re-issued with another tag");
    end
    env.wait_idle();
  endtask

  // code position of a data bit in the extended Hamming code of the specification
  function int unsigned code_position(int unsigned data_bit);
    int unsigned position;
    int unsigned seen;
    position = 2;
    seen = 0;
    while (1) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        if (seen == data_bit) begin
          return position;
        end
        seen++;
      end
    end
  endfunction

  function void check_data_report(error_event_t found, int unsigned word, int unsigned bit0,
                                  int unsigned bit1, bit double_bit, string where);
    logic [7:0] syndrome;
    syndrome = double_bit ? 8'(code_position(bit0) ^ code_position(bit1)) :
        8'(code_position(bit0) | 64);
    check(found.report.word == word, $sformatf(
          "%s: error report names word %0d, expected %0d", where, found.report.word, word));
    check(found.report.syndrome == syndrome, $sformatf(
          "%s: error report syndrome %h, expected %h", where, found.report.syndrome, syndrome));
    check(found.report.set == settings.set_of(found.report.line
          ) && found.report.bank == settings.bank_index, $sformatf(
          "%s: error report location bank %0d set %0d does not match line %h",
          where,
          found.report.bank,
          found.report.set,
          found.report.line
          ));
  endfunction

  task dir_ecc_data();
    line_addr_t line;
    link_request_t evict;
    error_event_t report;

    // single error: corrected, reported once, scrubbed
    line = fresh_line();
    env.inject(INJ_DATA, 7, 0, 1'b0, 1'b0, 5);
    bring_in(line, MESI_E);
    env.wait_injected();
    env.wait_done(env.load(line));
    env.take_error_report(ERR_DATA_CE, line, 1'b1, 200, report);
    check_data_report(report, 5, 7, 0, 1'b0, "single data error");
    env.wait_cycles(30);
    env.wait_done(env.load(line));
    env.wait_cycles(30);
    expect_line_requests(line, 1, "corrected line");

    // double error on a clean line: refetched once, OKAY
    line = fresh_line();
    env.inject(INJ_DATA, 3, 20, 1'b1, 1'b0, 9);
    bring_in(line, MESI_E);
    env.wait_injected();
    home.force_choice(line, CHOICE_E);
    env.wait_done(env.load(line));
    env.take_error_report(ERR_DATA_UE, line, 1'b1, 200, report);
    check_data_report(report, 9, 3, 20, 1'b1, "double data error");
    expect_sent(line, DREQ_RD_SHARED, 2, "double error on a clean line");

    // double error on a dirty line: SLVERR, poisoned writeback, then poison consumed
    line = fresh_line();
    env.inject(INJ_DATA, 0, 31, 1'b1, 1'b0, 2);
    bring_in(line, MESI_M);
    env.wait_injected();
    env.wait_done(env.load(line, 0, -1, 1'b1));
    env.take_error_report(ERR_DATA_UE, line, 1'b1, 200, report);
    check_data_report(report, 2, 0, 31, 1'b1, "double data error on a dirty line");
    env.wait_sent(line, DREQ_DIRTY_EVICT, 0, evict);
    check(evict.poison, "writeback after an uncorrectable error is not poisoned");
    env.wait_idle();
    check(home.poisoned(line), "home did not record the poisoned writeback");
    env.wait_done(env.load(line, 0, -1, 1'b1));
    env.expect_error_report(ERR_POISON, line);

    // a poisoned grant installs a poisoned line
    line = fresh_line();
    home.poison_next_grant[line] = 1'b1;
    home.force_choice(line, CHOICE_E);
    env.wait_done(env.load(line, 0, -1, 1'b1));
    env.expect_error_report(ERR_POISON, line);
    env.wait_done(env.load(line, 0, -1, 1'b1));
    env.expect_error_report(ERR_POISON, line);
    expect_line_requests(line, 1, "poisoned line");
  endtask

  task dir_ecc_tag();
    line_addr_t line;
    int unsigned serial;
    snoop_answer_t answer;

    // single error in the first copy, written by a store that makes the line M
    line = fresh_line();
    bring_in(line, MESI_E);
    env.inject(INJ_TAG, 2, 0, 1'b0, 1'b0, 0);
    env.wait_done(env.store(line, random_line(), word_mask(6)));
    env.wait_injected();
    env.wait_done(env.load(line));
    env.expect_error_report(ERR_TAG_CE, line);
    env.wait_done(env.load(line));
    expect_line_requests(line, 1, "corrected tag");
    snooper.submit(SNP_INV, line);
    expect_answer(line, 0, SRSP_I_FWD_M, "SnpInv after tag correction", answer);

    // double error in the first copy: repaired from the second, dirty data kept
    line = fresh_line();
    bring_in(line, MESI_E);
    env.inject(INJ_TAG, 2, 5, 1'b1, 1'b0, 0);
    env.wait_done(env.store(line, random_line(), word_mask(1) | word_mask(15)));
    env.wait_injected();
    env.wait_done(env.load(line));
    env.expect_error_report(ERR_TAG_CE, line);
    expect_line_requests(line, 1, "first tag copy repaired");
    snooper.submit(SNP_INV, line);
    expect_answer(line, 0, SRSP_I_FWD_M, "SnpInv after tag repair", answer);

    // both copies uncorrectable: the way is dropped and the line reads memory again
    line = fresh_line();
    bring_in(line, MESI_E);
    env.inject(INJ_TAG, 2, 5, 1'b1, 1'b1, 0);
    env.wait_done(env.store(line, random_line(), word_mask(3)));
    env.wait_injected();
    env.wait_idle();
    model.mutate(line, home.memory_of(line));
    home.force_choice(line, CHOICE_E);
    env.wait_done(env.load(line));
    env.expect_error_report(ERR_TAG_UE, line, 1'b0);
    expect_sent(line, DREQ_RD_SHARED, 2, "both tag copies lost");
  endtask

  task dir_same_line_replay();
    line_addr_t  line;
    line_addr_t  held_lines  [$];
    int unsigned sent_before;

    // tag ECC replay of the older of two stores
    for (int round = 0; round < 3; round++) begin
      line = fresh_line();
      bring_in(line, MESI_E);
      env.inject(INJ_TAG, 3, 0, 1'b0, 1'b0, 0);
      env.wait_done(env.store(line, random_line(), word_mask(0)));
      env.wait_injected();
      void'(env.store(line, random_line(), 64'h0000_0000_ffff_ffff, 0, 0));
      void'(env.store(line, random_line(), 64'h0000_ffff_ffff_0000, 0, 0));
      if (round > 0) begin
        void'(env.load(line, 0, 1));
        void'(env.atomic(line, AMO_ADD, 1'b1, 24, 64'd1, 64'd0, 0, 0));
      end
      env.wait_idle();
      env.expect_error_report(ERR_TAG_CE, line);
      env.wait_done(env.load(line));
    end

    // no free MSHR for the older store
    home.hold_all = 1'b1;
    sent_before   = home.sent.size();
    for (int i = 0; i < int'(settings.mshrs_per_bank); i++) begin
      held_lines.push_back(fresh_line());
      void'(env.load(held_lines[i], 0, i % 4));
    end
    while (home.sent.size() < sent_before + settings.mshrs_per_bank && !env.stopped) begin
      env.wait_cycles(1);
    end
    line = fresh_line();
    home.force_choice(line, CHOICE_M);
    void'(env.store(line, random_line(), 64'h0000_0000_ffff_ffff, 0, 0));
    void'(env.store(line, random_line(), 64'h0000_ffff_ffff_0000, 0, 0));
    void'(env.load(line, 0, 0));
    env.wait_cycles(50);
    expect_line_requests(line, 0, "no MSHR free");
    home.hold_all = 1'b0;
    env.wait_idle();
    expect_line_requests(line, 1, "store after MSHRs freed");

    // no free wait-buffer entry for the older store
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_M);
    void'(env.store(line, random_line(), word_mask(0), 0, 0));
    for (int i = 0; i < 20; i++) begin
      if (i % 3 == 2) begin
        void'(env.load(line, 0, i % 4));
      end else begin
        void'(env.store(line, random_line(), byte_mask_t'({$urandom(), $urandom()}) | 64'h1, 0,
                        i % 4));
      end
    end
    env.wait_cycles(100);
    home.hold_line[line] = 1'b0;
    env.wait_idle();
    expect_line_requests(line, 1, "waiters beyond the wait buffer");
    env.wait_done(env.load(line));
  endtask

  task rnd_bank();
    line_addr_t pool[$];
    int unsigned retries;
    int unsigned held;
    int unsigned snoop_percent;
    int unsigned atomic_percent;
    int unsigned pool_sets;
    pool_sets = 3;
    void'($value$plusargs("sets=%d", pool_sets));
    for (int s = 0; s < int'(pool_sets); s++) begin
      int unsigned set;
      set = $urandom_range(settings.sets - 1);
      settings.lines_of_set(set, settings.ways + 2, pool);
    end
    void'($value$plusargs("requests=%d", requests));

    env.driver.idle_percent = 30;
    env.monitor.ready_percent = 75;
    home.ready_percent = 80;
    home.retry_percent = 10;
    home.grant_delay_min = 1;
    home.grant_delay_max = 60;
    home.beat_spread = 8;
    home.ack_delay_min = 1;
    home.ack_delay_max = 40;
    home.request_latency_min = 0;
    home.request_latency_max = 6;
    home.shared_percent = 40;
    home.modified_percent = 50;
    home.defer_retry_percent = 30;
    snooper.ready_percent = 85;
    snooper.mutate_percent = 30;
    snoop_percent = 8;
    atomic_percent = 30;

    // heavier mixes
    void'($value$plusargs("snoops=%d", snoop_percent));
    void'($value$plusargs("link_ready=%d", home.ready_percent));
    void'($value$plusargs("grant_delay=%d", home.grant_delay_max));
    void'($value$plusargs("latency=%d", home.request_latency_max));

    // reductions for narrowing a failure down
    if ($test$plusargs("no_snoop")) begin
      snoop_percent = 0;
    end
    if ($test$plusargs("no_retry")) begin
      home.retry_percent = 0;
      home.defer_retry_percent = 0;
    end
    if ($test$plusargs("no_atomic")) begin
      atomic_percent = 0;
    end
    if ($test$plusargs("no_stall")) begin
      env.driver.idle_percent = 0;
      env.monitor.ready_percent = 100;
      home.ready_percent = 100;
      snooper.ready_percent = 100;
    end

    for (int i = 0; i < int'(requests) && !env.stopped; i++) begin
      line_addr_t  line;
      int unsigned choice;
      int unsigned gap;
      line = pool[$urandom_range(pool.size()-1)];
      choice = $urandom_range(99);
      gap = $urandom_range(2);
      if (choice < 40) begin
        void'(env.load(line, gap));
      end else if (choice < 100 - atomic_percent) begin
        byte_mask_t mask;
        case ($urandom_range(
            2
        ))
          0: mask = '1;
          1: mask = word_mask($urandom_range(15)) | word_mask($urandom_range(15));
          default: mask = byte_mask_t'({$urandom(), $urandom()}) | (64'h1 << $urandom_range(63));
        endcase
        void'(env.store(line, random_line(), mask, gap));
      end else begin
        amo_op_e op;
        bit wide;
        int unsigned offset;
        op = amo_op_e'($urandom_range(2));
        wide = $urandom_range(1);
        offset = atomic_offset(wide);
        void'(env.atomic(
            line,
            op,
            wide,
            offset,
            {
              $urandom(), $urandom()
            },
            ($urandom_range(
                1
            ) != 0) ? value_at(
                line, offset, wide
            ) : {$urandom(), $urandom()},
            gap
        ));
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

    // read every line back, then snoop every line out
    snooper.mutate_percent = 0;
    home.retry_percent = 0;
    env.driver.idle_percent = 0;
    foreach (pool[i]) begin
      void'(env.load(pool[i]));
    end
    env.wait_idle();
    foreach (pool[i]) begin
      snooper.submit(SNP_INV, pool[i]);
    end
    env.wait_idle();
    foreach (pool[i]) begin
      if (!home.poisoned(pool[i])) begin
        check(home.memory_of(pool[i]) == model.current(pool[i]), $sformatf(
              "final image of line %h differs from the model", pool[i]));
      end
    end

    env.check_events();
    retries = 0;
    foreach (home.delivered[i]) begin
      if (home.delivered[i].rsp.op == HRSP_RETRY) begin
        retries++;
      end
    end
    held = 0;
    foreach (snooper.answers[i]) begin
      if (snooper.answers[i].held) begin
        held++;
      end
    end
    sea_bank_log::info($sformatf(
                       "random: %0d responses, %0d link requests, %0d retries, %0d snoops (%0d held, worst %0d cycles), %0d writes by the other agent",
                       model.responses,
                       home.sent.size(),
                       retries,
                       snooper.answers.size(),
                       held,
                       snooper.worst_latency,
                       snooper.mutations
                       ));
  endtask

  // same-line stores and loads from one port in program order
  function void same_line_stream(line_addr_t line, int unsigned count, int unsigned gap,
                                 ref int unsigned serials[$]);
    for (int unsigned i = 0; i < count; i++) begin
      case (i % 3)
        0: serials.push_back(env.store(line, random_line(), word_mask(i % 16), gap, 0));
        1: serials.push_back(env.load(line, gap, 0));
        default: serials.push_back(env.store(line, random_line(), 64'h0000_00ff_0000_0f00, gap, 0));
      endcase
    end
  endfunction

  task wait_all(ref int unsigned serials[$]);
    foreach (serials[i]) begin
      env.wait_done(serials[i], 3000);
    end
  endtask

  // a request matches a fill entry in s2, and the fill installs and frees the entry before the
  // request decides in s3. the stream is moved across the grant so that one request sits in s2
  // in the cycle the entry is freed
  task dir_stale_match();
    for (int offset = 0; offset < 10; offset++) begin
      for (int unsigned gap = 1; gap <= 4; gap++) begin
        line_addr_t line;
        int unsigned serials[$];
        link_request_t request;
        line = fresh_line();
        home.hold_line[line] = 1'b1;
        home.forced_delay[line] = 0;
        home.force_choice(line, (gap % 2 == 0) ? CHOICE_E : CHOICE_M);
        serials.push_back(env.load(line, 0, 0));
        env.wait_sent(line, DREQ_RD_SHARED, 0, request);
        home.hold_line[line] = 1'b0;
        env.wait_cycles(offset);
        same_line_stream(line, 7, gap, serials);
        wait_all(serials);
        env.wait_idle();
        expect_line_requests(line, 1, "stream across a fill that frees its entry");
      end
    end
  endtask

  // a store waits behind a load miss granted S and replays with Upgrade. younger requests to
  // the line are in s1 to s3 when the fill replays it, or join after the replay, and none is
  // performed before the store. the same holds for waiters released by a victim entry that
  // drains or that a snoop takes
  task dir_replay_after_grant_s();
    for (int offset = 0; offset < 12; offset++) begin
      line_addr_t line;
      int unsigned serials[$];
      int unsigned store_serial;
      link_request_t request;
      line = fresh_line();
      home.hold_line[line] = 1'b1;
      home.forced_delay[line] = 0;
      home.force_choice(line, CHOICE_S);
      serials.push_back(env.load(line, 0, 0));
      store_serial = env.store(line, random_line(), word_mask(offset % 16), 0, 0);
      serials.push_back(store_serial);
      env.wait_sent(line, DREQ_RD_SHARED, 0, request);
      env.wait_cycles(4);
      home.hold_line[line] = 1'b0;
      env.wait_cycles(offset);
      same_line_stream(line, 6, offset % 3, serials);
      wait_all(serials);
      env.wait_idle();
      expect_sent(line, DREQ_UPGRADE, 1, "store behind GrantS");
    end

    for (int round = 0; round < 8; round++) begin
      int unsigned set;
      line_addr_t lines[$];
      line_addr_t victim;
      int unsigned serials[$];
      int unsigned extra;
      snoop_answer_t answer;
      set = $urandom_range(settings.sets - 1);
      settings.lines_of_set(set, 3 * settings.ways + 1, lines);
      victim = lines[0];
      bring_in(victim, MESI_M);
      home.hold_ack[victim] = 1'b1;
      extra = 1;
      while (home.count_sent(
          victim, DREQ_DIRTY_EVICT
      ) == 0 && extra < lines.size()) begin
        home.force_choice(lines[extra], CHOICE_E);
        env.wait_done(env.load(lines[extra]));
        extra++;
      end
      check(home.count_sent(victim, DREQ_DIRTY_EVICT) == 1, "dirty line was not evicted");
      home.force_choice(victim, CHOICE_S);
      serials.push_back(env.load(victim, 0, 0));
      serials.push_back(env.store(victim, random_line(), word_mask(round), 0, 0));
      env.wait_cycles(20);
      if (round % 2 == 0) begin
        home.release_acks(victim);
      end else begin
        snooper.submit(SNP_INV, victim);
      end
      env.wait_cycles(round / 2);
      same_line_stream(victim, 6, round % 3, serials);
      if (round % 2 == 1) begin
        expect_answer(victim, 0, SRSP_I_FWD_M, "SnpInv of a victim entry with waiters", answer);
        home.release_acks(victim);
      end
      wait_all(serials);
      env.wait_idle();
    end
  endtask

  // a tag error rejects the older of two same-line stores. the older one replays from the ring
  // while the younger one still waits there, and a second tag error on the rewritten entry
  // flushes it again, so it must go back ahead of the younger one. snoops to absent lines and
  // other-line loads take s0 slots between the replays
  task dir_replay_ring_order();
    for (int round = 0; round < 24; round++) begin
      line_addr_t  line;
      line_addr_t  other;
      int unsigned serials[$];
      line  = fresh_line();
      other = fresh_line();
      bring_in(line, MESI_E);
      bring_in(other, MESI_M);
      env.inject(INJ_TAG, 3, 0, 1'b0, 1'b0, 0);
      env.wait_done(env.store(line, random_line(), word_mask(0)));
      env.wait_injected();
      // the rewrite of the corrected entry is hit by the next injection
      env.inject(INJ_TAG, 5, 0, 1'b0, 1'b0, 0);
      serials.push_back(env.store(line, random_line(), 64'h0000_0000_ffff_ffff, 0, 0));
      serials.push_back(env.store(line, random_line(), 64'h0000_ffff_ffff_0000, 0, 0));
      serials.push_back(env.load(line, 0, 0));
      for (int i = 0; i < round % 3; i++) begin
        void'(env.load(other, 0, 1 + i % 3));
      end
      serials.push_back(env.atomic(line, AMO_ADD, 1'b1, 24, 64'd1, 64'd0, 0, 0));
      serials.push_back(env.store(line, random_line(), word_mask(round % 16), 0, 0));
      serials.push_back(env.load(line, 0, 0));
      env.wait_cycles(round % 8);
      for (int i = 0; i < 6; i++) begin
        snooper.submit(SNP_SHARED, fresh_line());
      end
      wait_all(serials);
      env.wait_injected();
      env.wait_idle();
      env.expect_error_report(ERR_TAG_CE, line);
      env.expect_error_report(ERR_TAG_CE, line, 1'b0);
      env.wait_done(env.load(line));
      expect_line_requests(line, 1, "tag replays");
    end
  endtask

  // every fill entry settled or waiting, with the lowest draining list headed by a store
  // behind GrantS that needs a fill entry of its own for its Upgrade. the first line's list
  // re-enters ahead of the others, so their waiters, which need nothing new, never re-enter.
  // the second line is granted first; its store takes the mshr of the first line's grant for
  // its Upgrade and leaves its loads behind, and the Upgrade finishes while that list still
  // drains. one line per other mshr takes the rest of the fill entries. the whole case is in
  // the wait buffer at once, which only corners with few mshrs a bank hold
  task dir_fill_livelock();
    for (int round = 0; round < 4 && !env.stopped; round++) begin
      int unsigned   mshrs;
      line_addr_t    first;
      line_addr_t    second;
      line_addr_t    others  [$];
      int unsigned   serials [$];
      link_request_t request;
      link_request_t upgrade;
      longint        granted;
      mshrs  = settings.mshrs_per_bank;
      first  = fresh_line();
      second = fresh_line();
      for (int unsigned i = 1; i < mshrs; i++) begin
        others.push_back(fresh_line());
      end
      foreach (others[i]) begin
        home.hold_line[others[i]] = 1'b1;
        home.force_choice(others[i], CHOICE_S);
      end
      home.hold_line[first]  = 1'b1;
      home.hold_line[second] = 1'b1;
      home.force_choice(first, CHOICE_S);
      home.force_choice(second, CHOICE_S);

      serials.push_back(env.load(first, 0, 0));
      serials.push_back(env.store(first, random_line(), '1, 0, 0));
      serials.push_back(env.load(second, 0, 1));
      serials.push_back(env.store(second, random_line(), '1, 0, 1));
      for (int i = 0; i < 3; i++) begin
        serials.push_back(env.load(second, 0, 1));
      end
      foreach (others[i]) begin
        serials.push_back(env.load(others[i], 0, 2));
        serials.push_back(env.store(others[i], random_line(), '1, 0, 2));
      end
      env.wait_sent(first, DREQ_RD_SHARED, 0, request);
      env.wait_sent(second, DREQ_RD_SHARED, 0, request);
      while (!env.driver.idle_now() && !env.stopped) begin
        env.wait_cycles(1);
      end
      env.wait_cycles(20);

      home.forced_delay[second] = 2;
      home.forced_delay[first] = 5 + round;
      home.hold_line[first] = 1'b0;
      home.hold_line[second] = 1'b0;
      env.wait_sent(second, DREQ_UPGRADE, 0, upgrade, 200);
      while (!home.find_delivery(
          upgrade.tag, HRSP_GRANT_M, granted
      ) && !env.stopped) begin
        env.wait_cycles(1);
      end
      env.wait_cycles(30);
      if (home.find_sent(first, DREQ_UPGRADE, 0, request)) begin
        check(request.cycle > granted,
              "case not built: the first line's Upgrade left before the second line's was granted");
      end
      foreach (others[i]) begin
        home.hold_line[others[i]] = 1'b0;
      end
      wait_all(serials);
      expect_sent(first, DREQ_UPGRADE, 1, "store behind GrantS");
      expect_sent(second, DREQ_UPGRADE, 1, "store behind GrantS");
      home.forced_delay.delete(first);
      home.forced_delay.delete(second);
      env.wait_idle();
    end
  endtask

  // a snoop parked on one fill entry while the fill path works through the long wait list of
  // another is answered within the bound of its own grant, right after the oldest waiter that
  // grant satisfies; the load behind that store misses again
  task dir_parked_snoop_order();
    for (int round = 0; round < 4; round++) begin
      line_addr_t    busy;
      line_addr_t    snooped;
      line_data_t    stored;
      link_request_t request;
      snoop_answer_t answer;
      int unsigned   serials  [$];
      int unsigned   accepted;
      int unsigned   quiet;
      busy    = fresh_line();
      snooped = fresh_line();
      stored  = random_line();
      home.hold_line[busy] = 1'b1;
      home.hold_line[snooped] = 1'b1;
      home.force_choice(busy, CHOICE_M);
      home.force_choice(snooped, CHOICE_M);
      serials.push_back(env.store(snooped, stored, '1, 0, 0));
      serials.push_back(env.load(snooped, 0, 0));
      for (int i = 0; i < 28; i++) begin
        serials.push_back(env.atomic(
                          busy, AMO_ADD, 1'b1, 8 * (i % 8), 64'(i + 1), 64'd0, 0, 1 + i % 3));
      end
      env.wait_sent(snooped, DREQ_RD_OWN, 0, request);
      env.wait_sent(busy, DREQ_RD_OWN, 0, request);

      // the bank takes atomics until its wait buffer is full
      accepted = env.driver.accepted;
      quiet = 0;
      while (!env.driver.idle_now() && quiet < 30 && !env.stopped) begin
        env.wait_cycles(1);
        quiet = (env.driver.accepted == accepted) ? quiet + 1 : 0;
        accepted = env.driver.accepted;
      end

      // the long list is granted first, the snooped line a little later
      home.forced_delay[busy] = 2;
      home.forced_delay[snooped] = 8 + 2 * round;
      home.hold_line[busy] = 1'b0;
      home.hold_line[snooped] = 1'b0;
      env.wait_cycles(2);
      check(home.gp_valid.exists(snooped) && home.gp_valid[snooped],
            "home did not record the grant it sent");
      snooper.submit(SNP_INV, snooped);
      expect_answer(snooped, 0, SRSP_I_FWD_M, "snoop parked behind a long list", answer);
      check(answer.held, "snoop was not held in its mshr");
      sea_bank_log::info($sformatf("held snoop answered %0d cycles after its grant", answer.latency
                         ));
      check(answer.data == stored, "snoop answered with other data than the store's");
      wait_all(serials);
      expect_sent(snooped, DREQ_RD_SHARED, 1, "load behind the answered snoop");
      home.forced_delay.delete(busy);
      home.forced_delay.delete(snooped);
      env.wait_idle();
    end
  endtask
endclass
