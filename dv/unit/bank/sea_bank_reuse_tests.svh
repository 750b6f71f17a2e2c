// mshr reuse with every mshr busy, hit and miss counts of replayed requests, and the state a
// prefetch installs
class sea_bank_reuse_tests extends sea_bank_review_tests;
  sea_bank_pf_agent agent;

  function new(sea_bank_env env, sea_bank_pf_agent agent);
    super.new(env);
    this.agent = agent;
  endfunction

  static function bit owns(string name);
    case (name)
      "dir_grant_s_count", "dir_pf_grant_e", "dir_interleaved_pair_reuse": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task run(string name);
    env.wait_sweep();
    env.driver.idle_percent = 0;
    env.monitor.ready_percent = 100;
    snooper.ready_percent = 100;
    case (name)
      "dir_grant_s_count": dir_grant_s_count();
      "dir_pf_grant_e": dir_pf_grant_e();
      "dir_interleaved_pair_reuse": dir_interleaved_pair_reuse();
      default: sea_bank_log::error($sformatf("test %s has no body", name));
    endcase
    env.wait_idle();
  endtask

  // hit and miss pulses since the marks, once the bank is idle
  task expect_counts(int unsigned hits_before, int unsigned misses_before, int unsigned hits,
                     int unsigned misses, string what);
    env.wait_idle();
    env.wait_cycles(4);
    check(env.event_hits - hits_before == hits && env.event_misses - misses_before == misses,
          $sformatf("%s: %0d hit and %0d miss pulses, expected %0d and %0d", what,
                    env.event_hits - hits_before, env.event_misses - misses_before, hits, misses));
  endtask

  // a load miss granted S, then a store or atomic to the line one to three cycles behind it and
  // a load behind that. the store replays and sends Upgrade, the load behind it replays and hits
  // the installed line, and each of the three port requests counts once, as a miss
  task dir_grant_s_count();
    for (int unsigned gap = 1; gap <= 3; gap++) begin
      for (int unsigned atomic = 0; atomic < 2; atomic++) begin
        line_addr_t line;
        int unsigned serials[$];
        int unsigned hits_before;
        int unsigned misses_before;
        link_request_t upgrade;
        string kind;
        string what;
        kind = "store";
        if (atomic) kind = "atomic";
        what = $sformatf("%s, gap %0d, behind a load granted S", kind, gap);
        line = fresh_line();
        env.wait_idle();
        hits_before = env.event_hits;
        misses_before = env.event_misses;
        home.hold_line[line] = 1'b1;
        home.force_choice(line, CHOICE_S);
        serials.push_back(env.load(line, 0, 0));
        if (atomic) begin
          serials.push_back(env.atomic(line, AMO_ADD, 1'b1, 16, 64'd3, 64'd0, gap, 1));
        end else begin
          serials.push_back(env.store(line, random_line(), word_mask(5), gap, 1));
        end
        serials.push_back(env.load(line, 0, 2));
        env.wait_cycles(30);
        home.hold_line[line] = 1'b0;
        env.wait_sent(line, DREQ_UPGRADE, 0, upgrade);
        foreach (serials[i]) begin
          env.wait_done(serials[i]);
        end
        expect_sent(line, DREQ_RD_SHARED, 1, what);
        expect_sent(line, DREQ_UPGRADE, 1, what);
        expect_counts(hits_before, misses_before, 0, 3, what);
      end
    end

    // a store hit on an E line counts one hit
    begin
      line_addr_t line;
      int unsigned hits_before;
      int unsigned misses_before;
      env.wait_idle();
      line = fresh_line();
      bring_in(line, MESI_E);
      hits_before = env.event_hits;
      misses_before = env.event_misses;
      env.wait_done(env.store(line, random_line(), '1));
      expect_counts(hits_before, misses_before, 1, 0, "store hit on E");
    end
  endtask

  // a prefetch or probe granted E installs S, so a later store sends Upgrade; a demand load
  // granted E keeps E and its store sends nothing
  task dir_pf_grant_e();
    agent.set_fields(settings.mshrs_per_bank > 4 ? 4 : settings.mshrs_per_bank - 1);
    for (int unsigned kind = 0; kind < 4; kind++) begin
      line_addr_t line;
      link_request_t upgrade;
      string what;
      line = fresh_line();
      home.force_choice(line, CHOICE_E);
      case (kind)
        0: begin
          what = "stride prefetch granted E";
          agent.stride(line, 3);
        end
        1: begin
          what = "walker prefetch granted E";
          agent.walker(line, 4);
        end
        2: begin
          what = "probe granted E";
          void'(agent.probe(line, 2, 5));
        end
        default: begin
          what = "demand load granted E";
          env.wait_done(env.load(line));
        end
      endcase
      wait_pf_idle();
      env.wait_idle();
      expect_sent(line, DREQ_RD_SHARED, 1, what);
      env.wait_done(env.store(line, random_line(), word_mask(1)));
      env.wait_idle();
      if (kind < 3) begin
        expect_sent(line, DREQ_UPGRADE, 1, {what, ", then a store"});
        if (home.count_sent(line, DREQ_UPGRADE) != 0) begin
          env.wait_sent(line, DREQ_UPGRADE, 0, upgrade);
        end
      end else begin
        expect_line_requests(line, 1, {what, ", then a store"});
      end
      env.wait_done(env.load(line));
    end
  endtask

  // two half-line stores to each fresh line against a home of fixed latency, each line's second
  // store queued behind the next line's first and the ports taken in turn, as the crossbar
  // interleaves four ports whose queues hold the two halves apart. the wait buffer fills with
  // waiters of busy mshrs, and a freed mshr's next request still leaves within the reuse bound:
  // from the cycle its last data beat reaches the bank to the cycle the next request is taken
  task dir_interleaved_pair_reuse();
    int unsigned serials[$];
    int unsigned last_request[int unsigned];
    line_addr_t lines[$];
    int unsigned reuses;
    int unsigned worst;
    int unsigned late;
    home.grant_delay_min = 160;
    home.grant_delay_max = 160;
    home.beat_spread = 0;
    home.shared_percent = 0;
    for (int unsigned i = 0; i < 640; i++) begin
      lines.push_back(fresh_line(int'(i % settings.sets)));
    end
    for (int unsigned i = 0; i <= lines.size(); i++) begin
      if (i < lines.size()) begin
        serials.push_back(env.store(lines[i], random_line(), {32'h0, {32{1'b1}}}, 0, int'(i % 4)));
      end
      if (i > 0) begin
        serials.push_back(env.store(lines[i-1], random_line(), {{32{1'b1}}, 32'h0}, 0,
                                    int'((i + 1) % 4)));
      end
    end

    watching = 1'b1;
    fork
      watch_frees();
    join_none
    foreach (serials[i]) begin
      env.wait_done(serials[i], 200000);
    end
    watching = 1'b0;

    reuses = 0;
    worst = 0;
    late = 0;
    foreach (home.sent[k]) begin
      link_request_t request;
      longint freed;
      int unsigned index;
      request = home.sent[k];
      if (request.tag.victim || !(request.op inside {DREQ_RD_SHARED, DREQ_RD_OWN})) begin
        continue;
      end
      index = request.tag.index;
      if (last_request.exists(index) && freed_at.exists(index)) begin
        freed = -1;
        foreach (freed_at[index][f]) begin
          if (freed_at[index][f] > home.sent[last_request[index]].cycle
              && freed_at[index][f] <= request.cycle) begin
            freed = freed_at[index][f];
          end
        end
        if (freed >= 0) begin
          reuses++;
          if (request.cycle - freed > worst) worst = int'(request.cycle - freed);
          if (request.cycle - freed > REUSE_BOUND) begin
            late++;
            if (late <= 5) begin
              sea_bank_log::error($sformatf(
                                  "mshr %0d freed at cycle %0d, next request at %0d, over the reuse bound of %0d",
                                  index,
                                  freed,
                                  request.cycle,
                                  REUSE_BOUND
                                  ));
            end
          end
        end
      end
      last_request[index] = k;
    end
    sea_bank_log::info(
        $sformatf(
        "%0d mshr reuses, worst %0d cycles, %0d over %0d", reuses, worst, late, REUSE_BOUND));
    check(reuses >= 200, $sformatf("only %0d mshr reuses measured", reuses));
  endtask

  task wait_pf_idle(longint limit = 5000);
    longint start;
    start = env.cycle;
    while (!agent.idle() && !env.stopped) begin
      env.wait_cycles(1);
      if (env.cycle - start > limit) begin
        sea_bank_log::error("prefetch agent not idle");
        break;
      end
    end
  endtask
endclass
