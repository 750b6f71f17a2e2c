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
      "dir_grant_s_count", "dir_pf_grant_e": return 1'b1;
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
