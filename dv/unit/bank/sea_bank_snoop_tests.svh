// victim entries forward their data once; after that the home holds the line's data and later
// snoops are answered from the cache alone, as the snoop answer table of the interface
// specification gives
class sea_bank_snoop_tests extends sea_bank_stray_tests;

  function new(sea_bank_env env);
    super.new(env);
  endfunction

  function bit known(string name);
    case (name)
      "dir_victim_forward_once": return 1'b1;
      default: return super.known(name);
    endcase
  endfunction

  task run(string name);
    case (name)
      "dir_victim_forward_once": begin
        env.wait_sweep();
        clean_entry_case(SNP_SHARED);
        clean_entry_case(SNP_INV);
        dirty_entry_case();
        env.wait_idle();
      end
      default: super.run(name);
    endcase
  endtask

  // second and third snoops to a cleaned line before its WbAck; the first one forwards
  task clean_entry_case(h2d_snp_op_e first);
    line_addr_t line;
    line_data_t value;
    snoop_answer_t answer;
    link_request_t wb;
    int unsigned done_before;
    int unsigned misses;
    int unsigned serial;
    longint ack_cycle;
    line = fresh_line();
    bring_in(line, MESI_M);
    env.wait_idle();
    value = model.current(line);
    home.hold_ack[line] = 1'b1;
    done_before = ops.done_events.size();
    void'(ops.submit(by_line(MAINT_CLEAN, line)));
    env.wait_sent(line, DREQ_WB_CLEAN, 0, wb);

    // forwarded once
    snooper.submit(first, line);
    expect_answer(line, 0, first == SNP_INV ? SRSP_I_FWD_M : SRSP_S_FWD_M,
                  "first snoop of a cleaned line before WbAck", answer);
    check(answer.data === value && !answer.poison, "first snoop of a cleaned line: data differs");

    // then answered from the cache, without data
    if (first == SNP_SHARED) begin
      snooper.submit(SNP_SHARED, line);
      expect_answer(line, 1, SRSP_S, "SnpShared after a forwarded clean", answer);
      snooper.submit(SNP_INV, line);
      expect_answer(line, 2, SRSP_I, "SnpInv after a forwarded clean", answer);
    end else begin
      snooper.submit(SNP_SHARED, line);
      expect_answer(line, 1, SRSP_I, "SnpShared after a forwarding SnpInv", answer);
      snooper.submit(SNP_INV, line);
      expect_answer(line, 2, SRSP_I, "SnpInv after a forwarding SnpInv", answer);
    end

    // the line is gone, so a load after the WbAck misses
    misses = home.count_sent(line, DREQ_RD_SHARED);
    serial = env.load(line);
    env.wait_cycles(40);
    check(ops.done_events.size() == done_before, "clean done before its WbAck");
    home.release_acks(line);
    env.wait_done(serial);
    env.wait_idle();
    check(ops.done_events.size() == done_before + 1, "clean not done once after its WbAck");
    void'(writeback_after(line, 0, wb, ack_cycle));
    check(ack_cycle >= 0, "clean's WbAck not delivered");
    check(home.count_sent(line, DREQ_RD_SHARED) == misses + 1,
          "load after an invalidated clean line did not miss");
  endtask

  // a DirtyEvict entry forwards to the first snoop and answers the next ones RspI
  task dirty_entry_case();
    int unsigned set;
    line_addr_t lines[$];
    line_addr_t victim;
    line_data_t expected;
    snoop_answer_t answer;
    int unsigned extra;
    set = $urandom_range(settings.sets - 1);
    settings.lines_of_set(set, 4 * settings.ways + 1, lines);
    victim = lines[0];
    bring_in(victim, MESI_M);
    home.hold_ack[victim] = 1'b1;
    extra = 1;
    while (home.count_sent(victim, DREQ_DIRTY_EVICT) == 0 && extra < lines.size()) begin
      home.force_choice(lines[extra], CHOICE_E);
      env.wait_done(env.load(lines[extra]));
      extra++;
    end
    check(home.count_sent(victim, DREQ_DIRTY_EVICT) == 1,
          "dirty line was not evicted by filling its set");

    expected = model.current(victim);
    snooper.submit(SNP_SHARED, victim);
    expect_answer(victim, 0, SRSP_I_FWD_M, "SnpShared on a DirtyEvict entry", answer);
    check(answer.data == expected && !answer.poison, "DirtyEvict entry forwarded wrong data");
    snooper.submit(SNP_INV, victim);
    expect_answer(victim, 1, SRSP_I, "SnpInv after a forwarding SnpShared", answer);
    snooper.submit(SNP_SHARED, victim);
    expect_answer(victim, 2, SRSP_I, "SnpShared after a forwarding SnpShared", answer);
    home.release_acks(victim);
    env.wait_idle();
    env.wait_done(env.load(victim));
  endtask
endclass
