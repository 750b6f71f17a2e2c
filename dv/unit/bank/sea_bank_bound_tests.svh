// bounds of the interface specification measured at the bank's ports
class sea_bank_bound_tests extends sea_bank_snoop_tests;
  localparam int unsigned REUSE_BOUND = 12;
  localparam int unsigned LATENCY = 60;
  longint freed_at[int unsigned][$];
  bit watching;

  function new(sea_bank_env env);
    super.new(env);
  endfunction

  function bit known(string name);
    case (name)
      "dir_snoop_hit_stream", "dir_upgrade_wait_share", "dir_store_miss_reuse": return 1'b1;
      default: return super.known(name);
    endcase
  endfunction

  task run(string name);
    case (name)
      "dir_snoop_hit_stream", "dir_upgrade_wait_share", "dir_store_miss_reuse": begin
        env.wait_sweep();
        env.driver.idle_percent = 0;
        env.monitor.ready_percent = 100;
        snooper.ready_percent = 100;
        case (name)
          "dir_snoop_hit_stream": dir_snoop_hit_stream();
          "dir_upgrade_wait_share": dir_upgrade_wait_share();
          default: dir_store_miss_reuse();
        endcase
        env.wait_idle();
      end
      default: super.run(name);
    endcase
  endtask

  // single-beat loads of resident lines, no gaps
  function void queue_hits(line_addr_t lines[$], int unsigned count, ref int unsigned serials[$]);
    for (int unsigned i = 0; i < count; i++) begin
      bank_req_t req;
      req = env.blank_request(REQ_LOAD, lines[i%lines.size()]);
      req.beats = 2'b01;
      serials.push_back(env.driver.submit(req, 0, 1'b0, -1));
    end
  endfunction

  // responses to the queued hits that arrived between two cycles
  task count_hits(int unsigned serials[$], longint window, output int unsigned count,
                  output longint first, output longint last);
    longint start;
    int unsigned done_before;
    start = env.cycle;
    done_before = 0;
    foreach (serials[i]) begin
      if (model.done(serials[i])) begin
        done_before++;
      end
    end
    env.wait_cycles(int'(window));
    count = 0;
    foreach (serials[i]) begin
      if (model.done(serials[i])) begin
        count++;
      end
    end
    count -= done_before;
    first = start;
    last  = env.cycle;
  endtask

  // snoops to resident lines while a bank sees a hit every cycle; the snooper checks the
  // answer bound of every snoop from its presentation
  task dir_snoop_hit_stream();
    line_addr_t hits[$];
    line_addr_t targets[$];
    line_addr_t burst[$];
    longint burst_start;
    longint burst_last;
    int unsigned serials[$];
    int unsigned count;
    longint first;
    longint last;
    snoop_answer_t answer;
    for (int unsigned i = 0; i < 8; i++) begin
      hits.push_back(fresh_line());
      bring_in(hits[i], MESI_E);
    end
    for (int unsigned i = 0; i < 12; i++) begin
      targets.push_back(fresh_line());
      bring_in(targets[i], (i % 3 == 0) ? MESI_M : ((i % 3 == 1) ? MESI_E : MESI_S));
    end
    for (int unsigned i = 0; i < SNOOP_LIMIT; i++) begin
      burst.push_back(fresh_line());
      bring_in(burst[i], MESI_M);
    end
    env.wait_idle();

    queue_hits(hits, 1200, serials);
    env.wait_cycles(30);
    fork
      count_hits(serials, 600, count, first, last);
      begin
        foreach (targets[i]) begin
          snooper.submit((i % 2 == 0) ? SNP_SHARED : SNP_INV, targets[i]);
          env.wait_cycles(45);
        end
      end
    join
    sea_bank_log::info($sformatf(
                       "%0d hit responses in cycles %0d to %0d, worst snoop answer %0d cycles",
                       count,
                       first,
                       last,
                       snooper.worst_latency
                       ));

    // the stream must have kept the data stages busy for the case to mean anything
    check(count * 4 >= 3 * 600, $sformatf(
          "only %0d hit responses in 600 cycles, the stream was not dense", count));
    foreach (targets[i]) begin
      env.wait_answer(targets[i], 0, answer);
    end

    // every snoop the credits allow, each forwarding dirty data, while the hits go on
    burst_start = env.cycle;
    foreach (burst[i]) begin
      snooper.submit(SNP_INV, burst[i]);
    end
    burst_last = 0;
    foreach (burst[i]) begin
      env.wait_answer(burst[i], 0, answer);
      check(answer.rsp.op == SRSP_I_FWD_M, $sformatf(
            "SnpInv of dirty line %h answered %0d", burst[i], answer.rsp.op));
      if (answer.cycle - burst_start > burst_last) begin
        burst_last = answer.cycle - burst_start;
      end
    end
    check(!model.done(serials[serials.size()-1]), "the hit stream ended before the snoop burst");
    sea_bank_log::info($sformatf(
                       "%0d dirty snoops in a burst answered within %0d cycles of the first",
                       burst.size(),
                       burst_last
                       ));
    foreach (serials[i]) begin
      env.wait_done(serials[i]);
    end
  endtask

  // an upgrade that finds no free mshr waits for one; meanwhile new hits of the same port
  // interface keep at least the one slot in four that the arbitration share leaves them
  task dir_upgrade_wait_share();
    line_addr_t hits[$];
    line_addr_t held[$];
    line_addr_t shared;
    int unsigned serials[$];
    int unsigned misses[$];
    int unsigned count;
    int unsigned store_serial;
    longint first;
    longint last;
    for (int unsigned i = 0; i < 8; i++) begin
      hits.push_back(fresh_line());
      bring_in(hits[i], MESI_E);
    end
    shared = fresh_line();
    bring_in(shared, MESI_S);
    env.wait_idle();

    // every mshr of the bank held by a miss the home does not answer
    for (int unsigned i = 0; i < settings.mshrs_per_bank; i++) begin
      held.push_back(fresh_line());
      home.hold_line[held[i]] = 1'b1;
      misses.push_back(env.load(held[i]));
    end
    env.wait_cycles(60);
    foreach (held[i]) begin
      check(home.count_line(held[i]) == 1, $sformatf(
            "held miss %0d of line %h was not sent, so the mshrs are not all taken", i, held[i]));
    end
    store_serial = env.store(shared, random_line(), '1);
    env.wait_cycles(40);

    queue_hits(hits, 800, serials);
    env.wait_cycles(20);
    count_hits(serials, 400, count, first, last);
    sea_bank_log::info($sformatf(
                       "%0d hit responses in cycles %0d to %0d while the upgrade waited",
                       count,
                       first,
                       last
                       ));
    check(count * 4 >= 400, $sformatf(
          "%0d hit responses in 400 cycles while an upgrade waited for an mshr, fewer than one in four",
          count));
    check(!model.done(store_serial), "store to the shared line done while every mshr was held");

    foreach (held[i]) begin
      home.hold_line[held[i]] = 1'b0;
    end
    env.wait_done(store_serial);
    foreach (misses[i]) begin
      env.wait_done(misses[i]);
    end
    foreach (serials[i]) begin
      env.wait_done(serials[i]);
    end
  endtask

  task watch_frees();
    bit busy[int unsigned];
    while (watching) begin
      @(posedge env.tb_vif.clk);
      for (int unsigned i = 0; i < settings.mshrs_per_bank; i++) begin
        if (busy.exists(i) && busy[i] && !home.mshr_busy[i]) begin
          freed_at[i].push_back(env.cycle);
        end
        busy[i] = home.mshr_busy[i];
      end
    end
  endtask

  // full-line stores to fresh lines without gaps against a home of fixed latency. all stores
  // are queued from the start, so a store waits whenever an mshr frees, and the mshr's next
  // request must leave within the reuse bound
  task dir_store_miss_reuse();
    int unsigned serials[$];
    link_request_t previous[int unsigned];
    int unsigned reuses;
    int unsigned worst;
    int unsigned late;
    home.grant_delay_min = LATENCY;
    home.grant_delay_max = LATENCY;
    home.beat_spread = 0;
    home.shared_percent = 0;
    // at most two lines a set, so no store needs a victim
    for (int unsigned i = 0; i < 400; i++) begin
      serials.push_back(env.store(fresh_line(int'(i % settings.sets)), random_line(), '1, 0));
    end

    // the cycle each mshr frees, as the home sees its last grant part
    watching = 1'b1;
    fork
      watch_frees();
    join_none
    foreach (serials[i]) begin
      env.wait_done(serials[i], 40000);
    end
    watching = 1'b0;

    reuses = 0;
    worst = 0;
    late = 0;
    foreach (home.sent[k]) begin
      link_request_t request;
      link_request_t earlier;
      longint freed;
      int unsigned index;
      request = home.sent[k];
      if (request.tag.victim || !(request.op inside {DREQ_RD_SHARED, DREQ_RD_OWN})) begin
        continue;
      end
      index = request.tag.index;
      if (previous.exists(index)) begin
        earlier = previous[index];
        freed = -1;
        if (freed_at.exists(index)) begin
          foreach (freed_at[index][f]) begin
            if (freed_at[index][f] > earlier.cycle && freed_at[index][f] <= request.cycle) begin
              freed = freed_at[index][f];
            end
          end
        end
        if (freed >= 0) begin
          reuses++;
          if (request.cycle - freed > worst) begin
            worst = int'(request.cycle - freed);
          end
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
      previous[index] = request;
    end
    sea_bank_log::info($sformatf(
                       "%0d mshr reuses, worst %0d cycles, %0d over %0d",
                       reuses,
                       worst,
                       late,
                       REUSE_BOUND
                       ));
    check(reuses >= 200, $sformatf("only %0d mshr reuses measured", reuses));
  endtask
endclass
