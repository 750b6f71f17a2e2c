typedef struct {
  train_t train;
  longint cycle;
} train_seen_t;

typedef struct {
  answer_t answer;
  probe_t  probe;
  longint  cycle;
} answer_seen_t;

// drives the prefetch and probe inputs of the bank and records its answers, training events and
// counter pulses
class sea_bank_pf_agent;
  virtual sea_bank_tb_if tb_vif;
  virtual sea_pf_req_if stride_vif;
  virtual sea_pf_req_if walker_vif;
  virtual sea_pf_probe_if probe_vif;
  virtual sea_pf_answer_if answer_vif;
  virtual sea_train_if train_vif;

  pf_req_t stride_queue[$];
  pf_req_t walker_queue[$];
  probe_t probe_queue[$];
  probe_t outstanding[int unsigned];
  int unsigned next_tag;
  int unsigned answer_ready_percent;
  longint cycle;

  answer_seen_t answers[$];
  train_seen_t events[$];
  int unsigned taken_stride;
  int unsigned taken_walker;
  int unsigned taken_probes;
  int unsigned taken_tags[int unsigned];
  int unsigned issued;
  int unsigned used;
  int unsigned late;
  int unsigned unused;
  int unsigned demand_misses;
  int unsigned dropped;
  int unsigned hidden_samples;
  longint hidden_total;
  int unsigned latency_samples;
  int unsigned last_latency;

  function new(virtual sea_bank_tb_if tb_vif, virtual sea_pf_req_if stride_vif,
               virtual sea_pf_req_if walker_vif, virtual sea_pf_probe_if probe_vif,
               virtual sea_pf_answer_if answer_vif, virtual sea_train_if train_vif);
    this.tb_vif = tb_vif;
    this.stride_vif = stride_vif;
    this.walker_vif = walker_vif;
    this.probe_vif = probe_vif;
    this.answer_vif = answer_vif;
    this.train_vif = train_vif;
    answer_ready_percent = 100;
    set_fields(4);
  endfunction

  // every page mapped unless a test narrows the host window
  function void set_fields(int unsigned reserve, logic [PAGE_W-1:0] host_base = '0,
                           logic [PAGE_W-1:0] host_limit = '1);
    pf_ctrl_t fields;
    fields = '0;
    fields.stride_en = 1'b1;
    fields.walk_en = 1'b1;
    fields.reserve = 8'(reserve);
    fields.host_window.base = host_base;
    fields.host_window.limit = host_limit;
    tb_vif.pf_fields = fields;
  endfunction

  function void stride(line_addr_t line, int unsigned stream);
    pf_req_t req;
    req.line   = line;
    req.stream = STREAM_ID_W'(stream);
    req.source = PF_SRC_STRIDE;
    stride_queue.push_back(req);
  endfunction

  function void walker(line_addr_t line, int unsigned stream);
    pf_req_t req;
    req.line   = line;
    req.stream = STREAM_ID_W'(stream);
    req.source = PF_SRC_WALKER;
    walker_queue.push_back(req);
  endfunction

  function probe_tag_t probe(line_addr_t line, int unsigned word, int unsigned stream);
    probe_t item;
    next_tag = (next_tag + 1) % (1 << $bits(probe_tag_t));
    while (outstanding.exists(next_tag)) next_tag = (next_tag + 1) % (1 << $bits(probe_tag_t));
    item.line = line;
    item.word = WORD64_IDX_W'(word);
    item.stream = STREAM_ID_W'(stream);
    item.tag = probe_tag_t'(next_tag);
    outstanding[next_tag] = item;
    probe_queue.push_back(item);
    return item.tag;
  endfunction

  task run();
    forever begin
      @(negedge tb_vif.clk);
      cycle++;
      drive();
      #1;
      sample ();
    end
  endtask

  function void drive();
    stride_vif.valid = tb_vif.rst_n && stride_queue.size() > 0;
    stride_vif.req   = stride_queue.size() > 0 ? stride_queue[0] : '0;
    walker_vif.valid = tb_vif.rst_n && walker_queue.size() > 0;
    walker_vif.req   = walker_queue.size() > 0 ? walker_queue[0] : '0;
    probe_vif.valid  = tb_vif.rst_n && probe_queue.size() > 0;
    probe_vif.probe  = probe_queue.size() > 0 ? probe_queue[0] : '0;
    answer_vif.ready = $urandom_range(99) < answer_ready_percent;
  endfunction

  function void sample ();
    if (!tb_vif.rst_n) return;
    if (stride_vif.valid && stride_vif.ready) begin
      void'(stride_queue.pop_front());
      taken_stride++;
    end
    if (walker_vif.valid && walker_vif.ready) begin
      void'(walker_queue.pop_front());
      taken_walker++;
    end
    if (probe_vif.valid && probe_vif.ready) begin
      taken_probes++;
      taken_tags[int'(probe_queue[0].tag)]++;
      void'(probe_queue.pop_front());
    end
    if (answer_vif.valid && answer_vif.ready) begin
      answer_seen_t seen;
      int unsigned  key;
      key = int'(answer_vif.answer.tag);
      if (!outstanding.exists(key)) begin
        sea_bank_log::error(
            $sformatf(
            "probe answer with tag %h that no outstanding probe has", answer_vif.answer.tag));
      end else begin
        seen.answer = answer_vif.answer;
        seen.probe  = outstanding[key];
        seen.cycle  = cycle;
        answers.push_back(seen);
        if (taken_tags.exists(key) && taken_tags[key] > 0) taken_tags[key]--;
        else sea_bank_log::error($sformatf("probe %h answered before it was taken", key));
        outstanding.delete(key);
      end
    end
    if (train_vif.valid) begin
      train_seen_t seen;
      seen.train = train_vif.train;
      seen.cycle = cycle;
      events.push_back(seen);
    end
    issued += train_vif.issued;
    used += train_vif.used;
    late += train_vif.late;
    unused += train_vif.unused;
    demand_misses += train_vif.demand_miss;
    dropped += train_vif.dropped;
    if (train_vif.hidden_valid) begin
      hidden_samples++;
      hidden_total += train_vif.hidden_cycles;
    end
    if (train_vif.latency_valid) begin
      latency_samples++;
      last_latency = train_vif.latency_cycles;
    end
  endfunction

  function bit idle();
    return stride_queue.size() == 0 && walker_queue.size() == 0 && probe_queue.size() == 0
        && outstanding.size() == 0;
  endfunction

  function int unsigned count_events(train_kind_e kind, line_addr_t line);
    int unsigned found;
    found = 0;
    foreach (events[i]) begin
      if (events[i].train.kind == kind && events[i].train.line == line) found++;
    end
    return found;
  endfunction

  function bit find_event(train_kind_e kind, line_addr_t line, output train_t found);
    foreach (events[i]) begin
      if (events[i].train.kind == kind && events[i].train.line == line) begin
        found = events[i].train;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit find_answer(probe_tag_t tag, output answer_seen_t found);
    foreach (answers[i]) begin
      if (answers[i].answer.tag == tag) begin
        found = answers[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
endclass

class sea_bank_pf_tests;
  sea_bank_env env;
  sea_bank_settings settings;
  sea_bank_home home;
  sea_bank_model model;
  sea_bank_snooper snooper;
  sea_bank_pf_agent agent;
  int unsigned next_tag;
  int unsigned checked;
  bit held_words[int unsigned][logic [63:0]];

  // the word a probe reads, in every image its line can hold now (after some prefix of the
  // accepted requests that covers the answered ones); called every cycle the probe is
  // outstanding
  function void remember_words(int unsigned key, line_addr_t line, int unsigned word);
    line_data_t image;
    model.touch(line);
    for (int unsigned i = model.done_max[line]; i <= model.count[line]; i++) begin
      image = model.image_after(line, i);
      held_words[key][image[word*64+:64]] = 1'b1;
    end
  endfunction

  function new(sea_bank_env env, sea_bank_pf_agent agent);
    this.env = env;
    this.agent = agent;
    settings = env.settings;
    home = env.home;
    model = env.model;
    snooper = env.snooper;
    next_tag = $urandom_range(4096, 1);
  endfunction

  function bit known(string name);
    case (name)
      "dir_pf_miss_use", "dir_pf_hit_drop", "dir_pf_reserve", "dir_pf_merge_load",
      "dir_pf_merge_store", "dir_probe", "dir_pf_unused", "dir_pf_late_lost", "dir_pf_unused_ecc",
      "rnd_bank_pf":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // the specification's reset value of the reserve, lowered where a bank has so few MSHRs that no
  // prefetch could ever allocate
  function int unsigned usual_reserve();
    return settings.mshrs_per_bank > 4 ? 4 : settings.mshrs_per_bank - 1;
  endfunction

  task run(string name);
    agent.set_fields(usual_reserve());
    env.wait_sweep();
    case (name)
      "dir_pf_miss_use": dir_pf_miss_use();
      "dir_pf_hit_drop": dir_pf_hit_drop();
      "dir_pf_reserve": dir_pf_reserve();
      "dir_pf_merge_load": dir_pf_merge_load();
      "dir_pf_merge_store": dir_pf_merge_store();
      "dir_probe": dir_probe();
      "dir_pf_unused": dir_pf_unused();
      "dir_pf_late_lost": dir_pf_late_lost();
      "dir_pf_unused_ecc": dir_pf_unused_ecc();
      "rnd_bank_pf": rnd_bank_pf();
      default: sea_bank_log::error($sformatf("test %s has no body", name));
    endcase
    wait_pf_idle();
    env.wait_idle();
    check(agent.outstanding.size() == 0, $sformatf(
          "%0d probes never answered", agent.outstanding.size()));
  endtask

  function line_addr_t fresh_line(int set = -1);
    int unsigned chosen_set;
    chosen_set = (set >= 0) ? set : $urandom_range(settings.sets - 1);
    next_tag += 7;
    return settings.line_of(chosen_set, longint'(next_tag));
  endfunction

  function void check(bit condition, string text);
    if (!condition) sea_bank_log::error(text);
  endfunction

  function void expect_count(string what, int unsigned seen, int unsigned expected);
    check(seen == expected, $sformatf("%s: %0d, expected %0d", what, seen, expected));
  endfunction

  task wait_pf_idle(longint limit = 5000);
    longint start;
    start = env.cycle;
    while (!agent.idle() && !env.stopped) begin
      env.wait_cycles(1);
      if (env.cycle - start > limit) begin
        sea_bank_log::error($sformatf("prefetch inputs not idle after %0d cycles", limit));
        return;
      end
    end
  endtask

  task settle();
    wait_pf_idle();
    env.wait_idle();
    env.wait_cycles(8);
  endtask

  function int unsigned load_stream(line_addr_t line, int unsigned stream);
    bank_req_t req;
    req = env.blank_request(REQ_LOAD, line);
    req.stream = STREAM_ID_W'(stream);
    return env.driver.submit(req, 0, 1'b0, -1);
  endfunction

  // the 64-bit word of a line as the model has it now
  function logic [63:0] model_word(line_addr_t line, int unsigned word);
    line_data_t image;
    image = model.current(line);
    return image[word*64+:64];
  endfunction

  task expect_answer(probe_tag_t tag, answer_status_e status, line_addr_t line, int unsigned word,
                     string where, longint limit = 3000);
    answer_seen_t found;
    longint start;
    start = env.cycle;
    while (!agent.find_answer(
        tag, found
    ) && env.cycle - start <= limit && !env.stopped) begin
      env.wait_cycles(1);
    end
    if (!agent.find_answer(tag, found)) begin
      sea_bank_log::error($sformatf("%s: probe %h of line %h not answered", where, tag, line));
      return;
    end
    check(found.answer.status == status, $sformatf(
          "%s: probe of line %h answered status %0d, expected %0d",
          where,
          line,
          found.answer.status,
          status
          ));
    if (status == ANSWER_OK) begin
      check(found.answer.word == model_word(line, word), $sformatf(
            "%s: probe of line %h word %0d returned %h, the model holds %h",
            where,
            line,
            word,
            found.answer.word,
            model_word(
                line, word
            )
            ));
    end
  endtask

  function void expect_event(train_kind_e kind, line_addr_t line, pf_src_e source,
                             int unsigned stream, string where);
    train_t found;
    if (!agent.find_event(kind, line, found)) begin
      sea_bank_log::error($sformatf("%s: no training event %0d for line %h", where, kind, line));
      return;
    end
    check(found.stream == STREAM_ID_W'(stream) && found.source == source, $sformatf(
          "%s: event %0d for line %h has stream %0d source %0d, expected %0d and %0d",
          where,
          kind,
          line,
          found.stream,
          found.source,
          stream,
          source
          ));
  endfunction

  // a prefetch miss asks RdShared and answers nobody; the first demand use reports the
  // prefetch's stream, later uses nothing; a demand miss trains with its own stream
  task dir_pf_miss_use();
    line_addr_t  line;
    line_addr_t  demand;
    int unsigned serial;
    line = fresh_line();
    agent.stride(line, 5);
    settle();
    expect_count("link RdShared for the prefetch", home.count_sent(line, DREQ_RD_SHARED), 1);
    expect_count("prefetches issued", agent.issued, 1);
    expect_count("demand misses after the prefetch", agent.demand_misses, 0);
    expect_count("training events of the prefetch", agent.events.size(), 0);

    serial = load_stream(line, 9);
    env.wait_done(serial);
    serial = load_stream(line, 9);
    env.wait_done(serial);
    settle();
    expect_count("link messages for the prefetched line", home.count_line(line), 1);
    expect_count("first uses", agent.used, 1);
    expect_count("use events", agent.count_events(TRAIN_USE, line), 1);
    expect_event(TRAIN_USE, line, PF_SRC_STRIDE, 5, "first use");
    expect_count("hidden latency samples", agent.hidden_samples, 1);
    check(agent.hidden_total > 0, "a first use reported no hidden cycles");

    demand = fresh_line();
    serial = load_stream(demand, 12);
    env.wait_done(serial);
    settle();
    expect_count("demand misses", agent.demand_misses, 1);
    expect_event(TRAIN_MISS, demand, PF_SRC_STRIDE, 12, "demand miss");
    check(agent.latency_samples >= 1, "no latency sample for a completed demand miss");
  endtask

  // a prefetch of a present line or of a line with an mshr is discarded without a count
  task dir_pf_hit_drop();
    line_addr_t  line;
    line_addr_t  pending;
    int unsigned serial;
    line = fresh_line();
    env.wait_done(load_stream(line, 1));
    agent.stride(line, 2);
    agent.walker(line, 3);
    settle();
    expect_count("link messages after prefetching a present line", home.count_line(line), 1);

    pending = fresh_line();
    home.hold_line[pending] = 1'b1;
    serial = load_stream(pending, 4);
    env.wait_cycles(40);
    agent.stride(pending, 5);
    agent.walker(pending, 6);
    env.wait_cycles(40);
    home.hold_line[pending] = 1'b0;
    env.wait_done(serial);
    settle();
    expect_count("link messages after prefetching a pending line", home.count_line(pending), 1);
    expect_count("prefetches issued", agent.issued, 0);
    expect_count("drops", agent.dropped, 0);
    expect_count("merge events", agent.late, 0);
  endtask

  // prefetches and probes take an mshr only while more than the reserve are free; demand
  // misses still take the reserved ones
  task dir_pf_reserve();
    int unsigned reserve;
    int unsigned held;
    line_addr_t held_lines[$];
    line_addr_t line;
    line_addr_t dropped_line;
    line_addr_t probe_line;
    probe_tag_t tag;
    int unsigned serials[$];
    reserve = settings.mshrs_per_bank >= 2 ? settings.mshrs_per_bank - 2 : 0;
    agent.set_fields(reserve);
    held = settings.mshrs_per_bank - reserve - 1;

    // one mshr above the reserve is left: one prefetch takes it
    repeat (held) begin
      line = fresh_line();
      home.hold_line[line] = 1'b1;
      held_lines.push_back(line);
      serials.push_back(load_stream(line, 1));
    end
    env.wait_cycles(60);
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    held_lines.push_back(line);
    agent.stride(line, 7);
    env.wait_cycles(60);
    expect_count("RdShared of the prefetch above the reserve", home.count_sent(line, DREQ_RD_SHARED
                 ), 1);

    // none is left above it: the next prefetch and probe are dropped
    dropped_line = fresh_line();
    probe_line   = fresh_line();
    agent.walker(dropped_line, 8);
    tag = agent.probe(probe_line, 3, 8);
    expect_answer(tag, ANSWER_DROPPED, probe_line, 3, "probe at the reserve");
    env.wait_cycles(40);
    expect_count("link messages of the dropped prefetch", home.count_line(dropped_line), 0);
    expect_count("link messages of the dropped probe", home.count_line(probe_line), 0);
    expect_count("drops", agent.dropped, 2);
    expect_count("prefetches issued", agent.issued, 1);

    // the reserved mshrs serve demand misses
    repeat (reserve) begin
      line = fresh_line();
      home.hold_line[line] = 1'b1;
      held_lines.push_back(line);
      serials.push_back(load_stream(line, 1));
    end
    env.wait_cycles(80);
    foreach (held_lines[i]) begin
      expect_count($sformatf("link requests of held line %0d", i), home.count_line(held_lines[i]),
                   1);
    end
    foreach (held_lines[i]) home.hold_line[held_lines[i]] = 1'b0;
    foreach (serials[i]) env.wait_done(serials[i]);
    settle();
    agent.set_fields(usual_reserve());
  endtask

  // a demand load joining a prefetch mshr is served by its fill and reported once as late
  task dir_pf_merge_load();
    line_addr_t  line;
    int unsigned serial;
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    agent.stride(line, 3);
    env.wait_cycles(30);
    serial = load_stream(line, 8);
    void'(load_stream(line, 8));
    env.wait_cycles(50);
    home.hold_line[line] = 1'b0;
    env.wait_done(serial);
    settle();
    env.wait_done(load_stream(line, 8));
    settle();
    expect_count("link messages", home.count_line(line), 1);
    expect_count("late prefetches", agent.late, 1);
    expect_count("merge events", agent.count_events(TRAIN_MERGE, line), 1);
    expect_event(TRAIN_MERGE, line, PF_SRC_STRIDE, 3, "demand merge");
    check(agent.hidden_samples == 1 && agent.hidden_total >= 20, $sformatf(
          "merge hid %0d cycles in %0d samples, expected one of at least 20",
          agent.hidden_total,
          agent.hidden_samples
          ));
    expect_count("first uses of a line a demand joined", agent.used, 0);
    expect_count("demand misses", agent.demand_misses, 0);
  endtask

  // a store joining a prefetch mshr granted S upgrades after the fill; a snoop meeting the line
  // is answered, and a later load sees the store
  task dir_pf_merge_store();
    line_addr_t line;
    int unsigned serial;
    snoop_answer_t answer;
    link_request_t upgrade;
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_S);
    agent.walker(line, 6);
    env.wait_cycles(30);
    serial = env.store(line, random_line(), word_mask(2) | word_mask(11));
    env.wait_cycles(40);
    home.hold_line[line] = 1'b0;
    env.wait_sent(line, DREQ_UPGRADE, 0, upgrade);
    env.wait_done(serial);
    env.wait_done(env.load(line));
    expect_count("RdShared", home.count_sent(line, DREQ_RD_SHARED), 1);
    expect_count("Upgrade", home.count_sent(line, DREQ_UPGRADE), 1);
    expect_count("RdOwn", home.count_sent(line, DREQ_RD_OWN), 0);
    expect_event(TRAIN_MERGE, line, PF_SRC_WALKER, 6, "store merge");

    // the same with a snoop right behind the shared grant
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    home.force_choice(line, CHOICE_S);
    agent.stride(line, 6);
    env.wait_cycles(30);
    serial = env.store(line, random_line(), word_mask(0));
    env.wait_cycles(30);
    home.hold_line[line] = 1'b0;
    env.wait_cycles(2);
    snooper.submit(SNP_INV, line);
    env.wait_answer(line, 0, answer);
    env.wait_done(serial);
    env.wait_done(env.load(line));
    settle();
    check(home.count_sent(line, DREQ_RD_SHARED) == 1, "prefetch of the snooped line not RdShared");
  endtask

  // probe hit, miss, join and unmapped answers
  task dir_probe();
    line_addr_t  line;
    probe_tag_t  tag;
    probe_tag_t  joined_tag;
    int unsigned serial;
    line_addr_t  mapped_line;

    // hit on a line a store made dirty
    line = fresh_line();
    home.force_choice(line, CHOICE_M);
    env.wait_done(env.store(line, random_line(), '1));
    tag = agent.probe(line, 5, 2);
    expect_answer(tag, ANSWER_OK, line, 5, "probe hit");
    tag = agent.probe(line, 0, 2);
    expect_answer(tag, ANSWER_OK, line, 0, "probe hit, word 0");
    expect_count("prefetches issued for hits", agent.issued, 0);

    // miss: RdShared, answered by the fill, the line then marked as a walker prefetch
    line = fresh_line();
    tag  = agent.probe(line, 7, 4);
    expect_answer(tag, ANSWER_OK, line, 7, "probe miss");
    settle();
    expect_count("RdShared of the probe miss", home.count_sent(line, DREQ_RD_SHARED), 1);
    expect_count("prefetches issued", agent.issued, 1);
    serial = load_stream(line, 20);
    env.wait_done(serial);
    settle();
    expect_event(TRAIN_USE, line, PF_SRC_WALKER, 4, "use of a probed line");

    // a probe joining a walker prefetch's mshr is answered by its fill
    line = fresh_line();
    home.hold_line[line] = 1'b1;
    agent.walker(line, 9);
    env.wait_cycles(30);
    joined_tag = agent.probe(line, 2, 9);
    tag = agent.probe(line, 6, 9);
    env.wait_cycles(40);
    begin
      answer_seen_t early;
      check(!agent.find_answer(joined_tag, early),
            "probe joining an mshr answered before its fill");
    end
    home.hold_line[line] = 1'b0;
    expect_answer(joined_tag, ANSWER_OK, line, 2, "probe joining a prefetch");
    expect_answer(tag, ANSWER_OK, line, 6, "second probe joining a prefetch");
    settle();
    expect_count("link messages of the joined line", home.count_line(line), 1);

    // a page outside the map: the probe answers DROPPED, the prefetch goes, both counted
    mapped_line = fresh_line();
    line = fresh_line();
    agent.set_fields(usual_reserve(), mapped_line[LINE_ADDR_W-1:6],
                     mapped_line[LINE_ADDR_W-1:6] + 1);
    if (line[LINE_ADDR_W-1:6] == mapped_line[LINE_ADDR_W-1:6]) line = line + (1 << 12);
    begin
      int unsigned drops_before;
      drops_before = agent.dropped;
      tag = agent.probe(line, 1, 3);
      agent.stride(line, 3);
      expect_answer(tag, ANSWER_DROPPED, line, 1, "unmapped probe");
      settle();
      expect_count("link messages of the unmapped line", home.count_line(line), 0);
      expect_count("drops of the unmapped probe and prefetch", agent.dropped - drops_before, 2);
    end
    agent.set_fields(usual_reserve());
  endtask

  // prefetched lines evicted or snooped away before use are each reported once; a line
  // reported unused misses again, one never reported is still present
  task dir_pf_unused();
    int unsigned set;
    line_addr_t prefetched[$];
    line_addr_t line;
    snoop_answer_t answer;
    set = $urandom_range(settings.sets - 1);
    for (int unsigned w = 0; w < settings.ways; w++) begin
      line = fresh_line(set);
      prefetched.push_back(line);
      agent.stride(line, 10 + w);
      settle();
    end
    expect_count("prefetches issued", agent.issued, settings.ways);
    for (int unsigned i = 0; i < 4 * settings.ways; i++) begin
      env.wait_done(load_stream(fresh_line(set), 1));
    end
    settle();
    foreach (prefetched[i]) begin
      int unsigned reported;
      reported = agent.count_events(TRAIN_UNUSED, prefetched[i]);
      check(reported <= 1, $sformatf("line %h reported unused %0d times", prefetched[i], reported));
      if (reported == 1) begin
        expect_event(TRAIN_UNUSED, prefetched[i], PF_SRC_STRIDE, 10 + i, "unused eviction");
      end
      env.wait_done(load_stream(prefetched[i], 2));
      settle();
      expect_count(
          $sformatf(
          "link messages of prefetched line %h (reported unused %0d)", prefetched[i], reported),
          home.count_line(prefetched[i]), 1 + reported);
    end
    begin
      int unsigned reports;
      reports = 0;
      foreach (agent.events[i]) reports += int'(agent.events[i].train.kind == TRAIN_UNUSED);
      expect_count("unused pulses against unused events", agent.unused, reports);
    end

    // a snoop invalidating an unused prefetched line
    line = fresh_line();
    agent.walker(line, 33);
    settle();
    snooper.submit(SNP_INV, line);
    env.wait_answer(line, 0, answer);
    settle();
    expect_count("unused reports of the snooped line", agent.count_events(TRAIN_UNUSED, line), 1);
    expect_event(TRAIN_UNUSED, line, PF_SRC_WALKER, 33, "snooped away");
  endtask

  // a held snoop takes a prefetch's copy right after its grant, and a demand load of the line
  // arrives a few cycles later, once for each delay. the load is counted exactly once: late when
  // the fill performs it, a demand miss when it misses again, and never both. at least one delay
  // must put the load on the entry after the snoop and before the entry settles
  task dir_pf_late_lost();
    int unsigned spread;
    int unsigned lost_joins;
    spread = home.beat_spread;
    home.beat_spread = 0;
    lost_joins = 0;
    for (int unsigned delay = 0; delay < 16; delay++) begin
      line_addr_t line;
      link_request_t request;
      snoop_answer_t answer;
      longint granted;
      int unsigned late_before;
      int unsigned used_before;
      int unsigned misses_before;
      int unsigned unused_before;
      int unsigned late_seen;
      int unsigned misses_seen;
      int unsigned reads;
      int unsigned serial;
      line = fresh_line();
      late_before = agent.late;
      used_before = agent.used;
      misses_before = agent.demand_misses;
      unused_before = agent.unused;
      home.hold_line[line] = 1'b1;
      home.force_choice(line, CHOICE_S);
      agent.stride(line, 3);
      env.wait_sent(line, DREQ_RD_SHARED, 0, request);
      home.forced_delay[line] = 20;
      home.hold_line[line] = 1'b0;
      env.wait_cycles(2);
      snooper.submit(SNP_INV, line);
      while (!home.find_delivery(request.tag, HRSP_GRANT_S, granted) && !env.stopped) begin
        env.wait_cycles(1);
      end
      env.wait_cycles(delay);
      serial = load_stream(line, 8);
      env.wait_answer(line, 0, answer);
      env.wait_done(serial);
      settle();
      check(answer.snp.grant_pending && answer.held, $sformatf(
            "delay %0d: the snoop was not held for the prefetch's grant", delay));
      late_seen = agent.late - late_before;
      misses_seen = agent.demand_misses - misses_before;
      reads = home.count_sent(line, DREQ_RD_SHARED);
      if (reads == 2 && agent.count_events(TRAIN_MERGE, line) == 1) lost_joins++;
      check(late_seen + misses_seen + (agent.used - used_before) == 1, $sformatf(
            "delay %0d: the load counted %0d late, %0d used, %0d demand misses (%0d RdShared)",
            delay,
            late_seen,
            agent.used - used_before,
            misses_seen,
            reads
            ));
      check(reads == 1 + misses_seen, $sformatf(
            "delay %0d: %0d RdShared with %0d demand misses counted", delay, reads, misses_seen));
      expect_count($sformatf("delay %0d: unused reports", delay), agent.unused - unused_before, 0);
    end
    home.beat_spread = spread;
    check(lost_joins > 0, "no delay joined the load to an entry whose copy the snoop had taken");
    sea_bank_log::info($sformatf("%0d of 16 delays joined an entry that had lost its copy",
                                 lost_joins));
  endtask

  // a prefetched line installed with a double-bit data error is dropped by s6 when a probe reads
  // it, and is reported unused once, with the prefetch's stream and source
  task dir_pf_unused_ecc();
    line_addr_t line;
    probe_tag_t tag;
    error_event_t report;
    line = fresh_line();
    env.inject(INJ_DATA, 3, 20, 1'b1, 1'b0, 6);
    agent.stride(line, 12);
    env.wait_injected();
    settle();
    expect_count("prefetches issued", agent.issued, 1);
    expect_count("unused reports before the probe", agent.unused, 0);

    tag = agent.probe(line, 1, 5);
    expect_answer(tag, ANSWER_OK, line, 1, "probe of a line with a double-bit error");
    env.take_error_report(ERR_DATA_UE, line, 1'b1, 200, report);
    settle();
    expect_count("RdShared of the line", home.count_sent(line, DREQ_RD_SHARED), 2);
    expect_count("unused pulses", agent.unused, 1);
    expect_count("unused events of the line", agent.count_events(TRAIN_UNUSED, line), 1);
    expect_event(TRAIN_UNUSED, line, PF_SRC_STRIDE, 12, "line dropped by s6");
    expect_count("uses", agent.used, 0);

    // the probe's own miss installed the line again, flagged for the walker
    env.wait_done(load_stream(line, 2));
    settle();
    expect_count("uses of the line the probe brought back", agent.used, 1);
    expect_event(TRAIN_USE, line, PF_SRC_WALKER, 5, "use after the refetch");
    expect_count("demand misses", agent.demand_misses, 0);
  endtask

  // the random bank test with prefetches and probes of its own lines mixed in: every load still
  // matches the model, and every probe is answered once with a value its line held
  task rnd_bank_pf();
    sea_bank_tests demand;
    line_addr_t seen[$];
    bit running;
    demand = new(env);
    agent.answer_ready_percent = 70;
    running = 1'b1;
    fork
      demand.run("rnd_bank");
      begin
        while (running && !env.stopped) begin
          env.wait_cycles(1);
          if (!running) break;
          if (env.req_vif.valid && env.req_vif.ready && seen.size() < 64) begin
            seen.push_back(env.req_vif.req.line);
          end
          // a bank with few MSHRs takes prefetches slowly, so the inputs are kept short
          if (seen.size() > 0 && $urandom_range(
                  99
              ) < 6 && agent.stride_queue.size() < 4 && agent.walker_queue.size() < 4 &&
                  agent.probe_queue.size() < 4) begin
            line_addr_t line;
            line = seen[$urandom_range(seen.size()-1)];
            case ($urandom_range(
                2
            ))
              0: agent.stride(line, $urandom_range(7));
              1: agent.walker(line, $urandom_range(7));
              default: begin
                probe_tag_t tag;
                tag = agent.probe(line, $urandom_range(7), $urandom_range(7));
                remember_words(int'(tag), line, agent.outstanding[int'(tag)].word);
              end
            endcase
          end
          foreach (agent.outstanding[key]) begin
            remember_words(key, agent.outstanding[key].line, agent.outstanding[key].word);
          end

          // every answer's word is one its line held while the probe was outstanding
          while (agent.answers.size() > checked) begin
            answer_seen_t found;
            found = agent.answers[checked];
            checked++;
            if (found.answer.status == ANSWER_OK) begin
              bit match;
              remember_words(int'(found.answer.tag), found.probe.line, found.probe.word);
              match = held_words[int'(found.answer.tag)].exists(found.answer.word);
              held_words.delete(int'(found.answer.tag));
              check(match, $sformatf(
                    "probe of line %h word %0d returned %h, never held there",
                    found.probe.line,
                    found.probe.word,
                    found.answer.word
                    ));
            end
          end
        end
      end
    join_any
    running = 1'b0;
    env.wait_cycles(2);
    settle();
    agent.answer_ready_percent = 100;
    check(agent.answers.size() == agent.taken_probes, $sformatf(
          "%0d probes taken, %0d answers", agent.taken_probes, agent.answers.size()));
    foreach (agent.taken_tags[key]) begin
      check(agent.taken_tags[key] == 0, $sformatf(
            "probe %h taken %0d times more than answered", key, agent.taken_tags[key]));
    end
    sea_bank_log::info($sformatf(
                       "random prefetch mix: %0d stride and %0d walker prefetches, %0d probes, %0d issued, %0d dropped, %0d uses, %0d late, %0d unused",
                       agent.taken_stride,
                       agent.taken_walker,
                       agent.taken_probes,
                       agent.issued,
                       agent.dropped,
                       agent.used,
                       agent.late,
                       agent.unused
                       ));
  endtask
endclass
