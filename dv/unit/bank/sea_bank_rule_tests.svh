// timing rules of the interface specification that the bank alone decides
class sea_bank_rule_tests extends sea_bank_review_tests;
  longint beat_cycles[$];
  bit recording;

  function new(sea_bank_env env);
    super.new(env);
  endfunction

  static function bit owns(string name);
    case (name)
      "dir_snoop_beats_busy": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task run(string name);
    env.wait_sweep();
    env.driver.idle_percent = 0;
    env.monitor.ready_percent = 100;
    snooper.ready_percent = 100;
    if (name == "dir_snoop_beats_busy") dir_snoop_beats_busy();
    env.wait_idle();
  endtask

  // cycles in which a snoop data beat leaves, sampled as the snooper samples
  task record_beats();
    while (recording && !env.stopped) begin
      @(negedge env.tb_vif.clk);
      #2;
      if (snooper.data_vif.valid && snooper.data_vif.ready) begin
        beat_cycles.push_back(env.cycle);
      end
    end
  endtask

  // every snoop the credits allow, each forwarding a dirty line, while a hit waits at the bank
  // every cycle. the channel needs two cycles a snoop, so once the first beat leaves it must
  // carry one beat every cycle until the last
  task dir_snoop_beats_busy();
    line_addr_t hits[$];
    line_addr_t burst[$];
    int unsigned serials[$];
    snoop_answer_t answer;
    longint start;
    int unsigned gaps;
    for (int unsigned i = 0; i < 8; i++) begin
      hits.push_back(fresh_line());
      bring_in(hits[i], MESI_E);
    end
    for (int unsigned i = 0; i < SNOOP_LIMIT; i++) begin
      burst.push_back(fresh_line());
      bring_in(burst[i], MESI_M);
    end
    env.wait_idle();

    queue_hits(hits, 400, serials);
    env.wait_cycles(40);
    recording = 1'b1;
    fork
      record_beats();
    join_none
    start = env.cycle;
    foreach (burst[i]) begin
      snooper.submit(SNP_INV, burst[i]);
    end
    foreach (burst[i]) begin
      env.wait_answer(burst[i], 0, answer);
      check(answer.rsp.op == SRSP_I_FWD_M, $sformatf(
            "SnpInv of dirty line %h answered %0d", burst[i], answer.rsp.op));
    end
    recording = 1'b0;
    check(!model.done(serials[serials.size()-1]), "the hit stream ended before the snoop burst");

    // beats back to back
    check(beat_cycles.size() == 2 * SNOOP_LIMIT, $sformatf(
          "%0d snoop data beats, expected %0d", beat_cycles.size(), 2 * SNOOP_LIMIT));
    gaps = 0;
    for (int unsigned i = 1; i < beat_cycles.size(); i++) begin
      if (beat_cycles[i] != beat_cycles[i-1] + 1) begin
        gaps++;
        sea_bank_log::error($sformatf(
                            "snoop data beat %0d left at cycle %0d, %0d cycles after beat %0d",
                            i,
                            beat_cycles[i] - start,
                            beat_cycles[i] - beat_cycles[i-1],
                            i - 1
                            ));
      end
    end
    if (beat_cycles.size() > 0) begin
      sea_bank_log::info($sformatf(
                         "%0d snoop data beats in cycles %0d to %0d after the first snoop, %0d gaps",
                         beat_cycles.size(),
                         beat_cycles[0] - start,
                         beat_cycles[$] - start,
                         gaps
                         ));
    end
    foreach (serials[i]) begin
      env.wait_done(serials[i]);
    end
  endtask
endclass
