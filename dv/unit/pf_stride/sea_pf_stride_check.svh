// drives training streams one event at a time and compares the unit's prefetches with
// sea_stride_ref
class sea_stride_check;
  virtual sea_pf_stride_tb_if vif;
  int unsigned                banks;
  int unsigned                engines;
  sea_stride_ref              model;
  int unsigned                errors;
  int unsigned                checks;
  longint                     cycle;
  int unsigned                ready_percent;
  int unsigned                max_errors;

  // prefetches seen, per stream and bank in handshake order
  longint                     seen[int unsigned]              [$];
  longint                     seen_uses                   [$];
  int unsigned                seen_streams                [$];
  longint                     count_sum[string];
  int unsigned                wrong_bank;
  int unsigned                wrong_source;

  // generator state of each stream
  longint                     position[int unsigned];
  longint                     stride[int unsigned];
  longint                     present[int unsigned]           [$];
  int unsigned                issued_so_far[int unsigned];

  function new(virtual sea_pf_stride_tb_if vif, int unsigned banks, int unsigned engines);
    this.vif = vif;
    this.banks = banks;
    this.engines = engines;
    model = new(engines);
    ready_percent = 100;
    max_errors = 4;
  endfunction

  function void error(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function void check(bit condition, string text);
    checks++;
    if (!condition) error(text);
  endfunction

  function int unsigned bank_of(longint line);
    return (banks > 1) ? int'(line % banks) : 0;
  endfunction

  function void set_ctrl(int unsigned distance_max, int unsigned affinity);
    vif.ctrl.distance_max <= 6'(distance_max);
    vif.ctrl.affinity <= 8'(affinity);
    model.distance_max = distance_max;
    model.affinity = affinity;
  endfunction

  task automatic reset_dut();
    vif.rst_n <= 1'b0;
    vif.train_valid <= '0;
    vif.latency_valid <= '0;
    vif.issued <= '0;
    vif.hidden_valid <= '0;
    for (int b = 0; b < MAX_BANKS; b++) begin
      vif.hidden_cycles[b] <= '0;
      vif.train[b] <= '0;
      vif.latency_cycles[b] <= '0;
      vif.pf_ready[b] <= 1'b1;
    end
    vif.ctrl <= '0;
    vif.ctrl.stride_en <= 1'b1;
    vif.ctrl.reserve <= 8'd4;
    vif.ctrl.walk_timeout <= 8'd64;
    vif.ctrl.host_window.base <= '0;
    vif.ctrl.host_window.limit <= '1;
    model.reset();
    set_ctrl(16, 200);
    repeat (4) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    seen.delete();
    seen_uses.delete();
    seen_streams.delete();
    count_sum.delete();
    @(posedge vif.clk);
  endtask

  task automatic monitor();
    forever begin
      @(posedge vif.clk);
      cycle++;
      for (int b = 0; b < banks; b++) begin
        if (vif.pf_valid[b] && vif.pf_ready[b]) begin
          seen[vif.pf_req[b].stream].push_back(vif.pf_req[b].line);
          if (bank_of(vif.pf_req[b].line) != b) wrong_bank++;
          if (vif.pf_req[b].source != PF_SRC_STRIDE) wrong_source++;
        end
        vif.pf_ready[b] <= ($urandom_range(99) < ready_percent);
      end
      if (vif.rst_n) begin
        if (vif.use_valid) begin
          seen_uses.push_back(vif.use_line);
          seen_streams.push_back(vif.use_stream);
        end
        count_sum["used"] += vif.count.used;
        count_sum["late"] += vif.count.late;
        count_sum["unused"] += vif.count.unused;
        count_sum["miss"] += vif.count.demand_miss;
        count_sum["dropped"] += vif.count.dropped;
        count_sum["issued"] += vif.count.issued;
        count_sum["hidden"] += vif.count.hidden;
      end
    end
  endtask

  // one event on its line's bank, then wait until the prefetches it causes have left
  task automatic send(train_kind_e kind, int unsigned stream, longint line,
                      pf_src_e source = PF_SRC_STRIDE, int unsigned spacing = 0);
    int unsigned b = bank_of(line);
    int unsigned quiet = 0;
    vif.train_valid[b]  <= 1'b1;
    vif.train[b].kind   <= kind;
    vif.train[b].source <= source;
    vif.train[b].stream <= STREAM_ID_W'(stream);
    vif.train[b].line   <= LINE_ADDR_W'(line);
    model.take(kind, source, stream, line, cycle);
    model.issue();
    if ($urandom_range(3) == 0) begin
      int unsigned hidden = $urandom_range(400);
      vif.issued[b] <= 1'b1;
      vif.hidden_valid[b] <= 1'b1;
      vif.hidden_cycles[b] <= CYCLE_W'(hidden);
      model.count_sum["issued"]++;
      model.count_sum["hidden"] += hidden;
    end
    @(posedge vif.clk);
    vif.train_valid[b] <= 1'b0;
    vif.issued[b] <= 1'b0;
    vif.hidden_valid[b] <= 1'b0;
    if (spacing != 0) begin
      repeat (spacing - 1) @(posedge vif.clk);
      return;
    end else begin
      repeat (12) @(posedge vif.clk);
      while (quiet < 6) begin
        @(posedge vif.clk);
        quiet = (vif.pf_valid == '0) ? quiet + 1 : 0;
      end
    end
    compare(stream);
  endtask

  // the unit's prefetches of a stream against the model's, in order
  function void compare(int unsigned touched);
    foreach (model.expected[stream]) begin
      longint expected[$] = model.expected[stream];
      longint observed[$];
      if (seen.exists(stream)) observed = seen[stream];
      checks++;
      if (ready_percent < 100) begin
        // a stalled bank slot lets later lines of the stream pass on other banks
        expected.sort();
        observed.sort();
      end
      if (expected != observed) begin
        if (seen.exists(stream)) observed = seen[stream];
        error($sformatf(
              "stream %0d prefetched %p, model %p (after an event of stream %0d)",
              stream,
              observed,
              expected,
              touched
              ));
        model.dump_history(stream);
        model.expected[stream] = observed;
      end
    end
    foreach (seen[stream]) begin
      if (!model.expected.exists(stream)) begin
        checks++;
        error($sformatf("stream %0d prefetched %p, model none", stream, seen[stream]));
        model.dump_history(stream);
        model.expected[stream] = seen[stream];
      end
    end
  endfunction

  task automatic latency_samples(int unsigned value, int unsigned samples);
    repeat (samples) begin
      int unsigned b = $urandom_range(banks - 1);
      vif.latency_valid[b]  <= 1'b1;
      vif.latency_cycles[b] <= LATENCY_W'(value);
      model.latency_sample(value);
      @(posedge vif.clk);
      vif.latency_valid[b] <= 1'b0;
    end
    repeat (4) @(posedge vif.clk);
    check(vif.latency == LATENCY_W'(model.latency_cycles()), $sformatf(
          "PF_DISTANCE.LATENCY %0d, model %0d", vif.latency, model.latency_cycles()));
  endtask

  // next access of a stream: a use of a line its engine prefetched, else a miss
  task automatic access (int unsigned stream);
    longint line = position[stream] + stride[stream];
    int index[$] = present[stream].find_first_index(x) with (x == line);
    position[stream] = line;
    if (index.size() > 0) begin
      present[stream].delete(index[0]);
      send(($urandom_range(3) == 0) ? TRAIN_MERGE : TRAIN_USE, stream, line);
    end else begin
      send(TRAIN_MISS, stream, line);
    end
  endtask

  // lines the model expects prefetched become present for the generator
  function void collect_present();
    foreach (model.expected[stream]) begin
      while (model.expected[stream].size() > present_count(
          stream
      )) begin
        present[stream].push_back(model.expected[stream][present_count(stream)]);
        issued_so_far[stream]++;
      end
    end
  endfunction

  function int unsigned present_count(int unsigned stream);
    return issued_so_far.exists(stream) ? issued_so_far[stream] : 0;
  endfunction

  function void new_stream(int unsigned stream);
    longint magnitude = ($urandom_range(3) == 0) ? $urandom_range(2, 40) : 1;
    stride[stream] = ($urandom_range(4) == 0) ? -magnitude : magnitude;
    position[stream] = (longint'(stream) << 24) + (longint'($urandom_range(1023)) << 12) +
        64'h1000_0000;
  endfunction

  // random streams, more of them than engines when crowded is set
  task automatic test_random(int unsigned events, bit crowded);
    int unsigned streams = crowded ? engines + 4 + $urandom_range(engines) : engines / 2 + 1;
    int unsigned walker_uses = 0;
    if (streams > 36) streams = 36;
    set_ctrl($urandom_range(2, 16), ($urandom_range(1) == 0) ? 200 : $urandom_range(8, 60));
    $display("INFO streams %0d distance max %0d affinity %0d", streams, model.distance_max,
             model.affinity);
    // a long latency makes the distance the state's cap
    latency_samples(60000, 3);
    for (int s = 0; s < int'(streams); s++) new_stream(s + 1);
    for (int i = 0; i < int'(events) && errors < max_errors; i++) begin
      int unsigned stream = $urandom_range(streams);
      int unsigned choice = $urandom_range(99);
      // hot streams come back often, so their engines climb
      if (stream > 4 && $urandom_range(1) == 0) stream = $urandom_range(1, 4);
      if (stream == 0) stream = 1;
      collect_present();
      if (choice < 70) begin
        access (stream);
      end else if (choice < 78) begin
        // jump to a new place with the same stride: a short affine stream
        position[stream] += stride[stream] * $urandom_range(50, 400);
        access (stream);
      end else if (choice < 83) begin
        new_stream(stream);
        access (stream);
      end else if (choice < 90 && present[stream].size() > 0) begin
        // an unused prefetched line is evicted
        int unsigned k = $urandom_range(present[stream].size() - 1);
        longint line = present[stream][k];
        present[stream].delete(k);
        send(TRAIN_UNUSED, stream, line);
      end else if (choice < 95) begin
        // a one-off miss of an unrelated stream
        send(TRAIN_MISS, 40 + $urandom_range(20), 64'h9000_0000 + $urandom_range(1 << 20));
      end else begin
        longint line = 64'h7000_0000 + $urandom_range(1 << 20);
        send(($urandom_range(1) == 0) ? TRAIN_USE : TRAIN_MERGE, $urandom_range(63), line,
             PF_SRC_WALKER);
        walker_uses++;
      end
    end
    finish_checks();
    $display("INFO %0d events, %0d prefetches expected, %0d walker uses", events, expected_total(),
             walker_uses);
    foreach (model.seen_case[name]) $display("INFO case %s: %0d", name, model.seen_case[name]);
    // the stream mix must reach the density and affinity paths
    check(model.seen_case.exists("affinity rebase"), "no affinity rebase was driven");
    if (crowded) begin
      check(model.seen_case.exists("PEM in ENGINE_TC"), "no engine was freed by PEM");
      check(model.seen_case.exists("PEM in ENGINE_HC6") || model.seen_case.exists(
            "PEM in ENGINE_HC4"), "no PEM reached a confident engine");
    end
  endtask

  function int unsigned expected_total();
    int unsigned total = 0;
    foreach (model.expected[s]) total += model.expected[s].size();
    return total;
  endfunction

  function void finish_checks();
    check(seen_uses == model.expected_uses && seen_streams == model.expected_streams, $sformatf(
          "walker uses %0d lines %p streams %p, model %0d lines",
          seen_uses.size(),
          seen_uses,
          seen_streams,
          model.expected_uses.size()
          ));
    check(wrong_bank == 0, $sformatf("%0d prefetches on the wrong bank", wrong_bank));
    check(wrong_source == 0, $sformatf("%0d prefetches without the stride source", wrong_source));
    foreach (model.count_sum[name]) begin
      longint got = count_sum.exists(name) ? count_sum[name] : 0;
      check(got == model.count_sum[name], $sformatf(
            "counter %s %0d, model %0d", name, got, model.count_sum[name]));
    end
    check(count_sum["dropped"] == 0, $sformatf(
          "%0d dropped with one event in flight", count_sum["dropped"]));
  endfunction

  // one stream climbs to HC6 with accesses exactly spacing cycles apart
  task automatic test_distance();
    // spacing, latency and PF_DISTANCE.MAX: distances 5, 4, 2 (3 capped), 6, 3 and 1
    int unsigned cases[$] = '{
        20,
        90,
        16,
        30,
        100,
        16,
        25,
        60,
        2,
        40,
        500,
        16,
        50,
        120,
        16,
        64,
        64,
        16
    };
    int unsigned stream = 1;
    for (int c = 0; c < cases.size(); c += 3) begin
      int unsigned spacing = cases[c];
      int unsigned latency = cases[c+1];
      longint line = 64'h2000_0000 + longint'(c) * 64'h10_0000;
      reset_dut();
      set_ctrl(cases[c+2], 200);
      latency_samples(latency, 8);
      send(TRAIN_MISS, stream, line, PF_SRC_STRIDE, spacing);
      line++;
      send(TRAIN_MISS, stream, line, PF_SRC_STRIDE, spacing);
      repeat (12) begin
        line++;
        send(TRAIN_USE, stream, line, PF_SRC_STRIDE, spacing);
      end
      repeat (30) @(posedge vif.clk);
      compare(stream);
      begin
        int e = model.find(stream);
        $display("INFO spacing %0d latency %0d max %0d: %s, distance %0d, %0d prefetches", spacing,
                 latency, cases[c+2], model.engine[e].state.name(), model.distance(e),
                 model.expected[stream].size());
      end
    end
  endtask

  // clearing STRIDE_EN turns every engine off
  task automatic test_enable();
    latency_samples(60000, 2);
    for (int s = 1; s <= 3; s++) begin
      longint line = 64'h3000_0000 + s * 64'h10_0000;
      send(TRAIN_MISS, s, line);
      for (int k = 1; k < 6; k++) send(TRAIN_USE, s, line + k);
    end
    vif.ctrl.stride_en <= 1'b0;
    model.disable_all();
    repeat (20) @(posedge vif.clk);
    vif.ctrl.stride_en <= 1'b1;
    model.enabled = 1'b1;
    repeat (4) @(posedge vif.clk);
    compare(0);
    // the old streams allocate again from OFF
    for (int s = 1; s <= 3; s++) begin
      longint line = 64'h3000_0000 + s * 64'h10_0000 + 6;
      send(TRAIN_MISS, s, line);
      send(TRAIN_USE, s, line + 1);
      send(TRAIN_MISS, s, line + 2);
    end
    finish_checks();
  endtask

  task automatic run(string name);
    fork
      monitor();
    join_none
    reset_dut();
    case (name)
      "indep_random": test_random(1500, 1'b0);
      "indep_crowded": test_random(2500, 1'b1);
      "indep_backpressure": begin
        ready_percent = 60;
        test_random(1500, 1'b1);
      end
      "indep_distance": test_distance();
      "indep_enable": test_enable();
      default: error($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
