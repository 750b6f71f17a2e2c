// fill path throughput: stores that every fill merges, measured as mshr reuse at the link
class sea_bank_fill_tests extends sea_bank_review_tests;
  localparam int unsigned STREAM_LATENCY = 160;
  localparam int unsigned STREAM_LINES = 640;

  function new(sea_bank_env env);
    super.new(env);
  endfunction

  function bit known(string name);
    case (name)
      "dir_store_pair_reuse": return 1'b1;
      default: return super.known(name);
    endcase
  endfunction

  task run(string name);
    case (name)
      "dir_store_pair_reuse": begin
        env.wait_sweep();
        env.driver.idle_percent = 0;
        env.monitor.ready_percent = 100;
        snooper.ready_percent = 100;
        dir_store_pair_reuse();
        env.wait_idle();
      end
      default: super.run(name);
    endcase
  endtask

  // two half-line stores to each fresh line without gaps against a home of fixed latency, so
  // every fill performs a waiting store after the one that missed. an mshr that frees while
  // stores are queued must send its next request within the reuse bound
  task dir_store_pair_reuse();
    int unsigned serials[$];
    int unsigned last_request[int unsigned];
    int unsigned reuses;
    int unsigned worst;
    int unsigned late;
    home.grant_delay_min = STREAM_LATENCY;
    home.grant_delay_max = STREAM_LATENCY;
    home.beat_spread = 0;
    home.shared_percent = 0;
    for (int unsigned i = 0; i < STREAM_LINES; i++) begin
      line_addr_t line;
      line = fresh_line(int'(i % settings.sets));
      for (int unsigned half = 0; half < 2; half++) begin
        byte_mask_t mask;
        mask = half == 0 ? {32'h0, {32{1'b1}}} : {{32{1'b1}}, 32'h0};
        serials.push_back(env.store(line, random_line(), mask, 0));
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

    // each request against the last free of its mshr since the request before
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
endclass
