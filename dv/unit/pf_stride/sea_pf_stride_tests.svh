localparam longint TARGET_BASE = 64'h10_0000;
localparam int unsigned TARGET = 1;

task automatic spaced(train_kind_e kind, int unsigned stream, longint line,
                      pf_src_e source = PF_SRC_STRIDE);
  send(kind, stream, line, source);
  idle(12);
endtask

function longint predicted(int unsigned stream);
  int e = model.find(stream);
  return (e < 0) ? 0 : model.engine[e].predicted;
endfunction

// dense streams on every engine but the target's
task automatic fill_dense(int unsigned first_stream, int unsigned streams);
  for (int i = 0; i < streams; i++) begin
    longint base = 64'h20_0000 + i * 64'h1000;
    for (int k = 0; k < 3; k++) spaced(TRAIN_MISS, first_stream + i, base + k);
  end
endtask

// a sparse target stream in the given state, all other engines dense
task automatic build_target(engine_state_e target);
  spaced(TRAIN_MISS, TARGET, TARGET_BASE);
  fill_dense(10, engines - 1);
  if (target == ENGINE_SD) begin
    spaced(TRAIN_MISS, TARGET, TARGET_BASE + 4);
  end else if (target == ENGINE_TC) begin
    spaced(TRAIN_MISS, TARGET, TARGET_BASE + 4);
    spaced(TRAIN_MISS, 60, 64'h90_0000);
  end else begin
    spaced(TRAIN_MISS, TARGET, TARGET_BASE + 4);
    spaced(TRAIN_MISS, TARGET, TARGET_BASE + 8);
    if (target == ENGINE_AFD) begin
      spaced(TRAIN_UNUSED, TARGET, TARGET_BASE + 12);
    end else begin
      for (engine_state_e s = ENGINE_LC1; s != target; s = model_state(TARGET)) begin
        spaced(TRAIN_USE, TARGET, predicted(TARGET));
      end
    end
  end
  check(model_state(TARGET) == target, $sformatf(
        "target built in %s, wanted %s", model_state(TARGET).name(), target.name()));
  compare($sformatf("built %s", target.name()));
endtask

task automatic apply_event(string name, bit late);
  longint line = predicted(TARGET);
  if (late) begin
    vif.ctrl.affinity <= 8'd0;
    model.affinity = 0;
  end
  case (name)
    "MP": spaced(TRAIN_MISS, TARGET, line);
    "MU": spaced(TRAIN_MISS, TARGET, line + 1000);
    "PU": spaced(TRAIN_USE, TARGET, line);
    "PV": spaced(TRAIN_UNUSED, TARGET, line);
    default: spaced(TRAIN_MISS, 61, 64'ha0_0000);
  endcase
endtask

task automatic test_fsm_table();
  engine_state_e states[] = '{
      ENGINE_SD,
      ENGINE_TC,
      ENGINE_AFD,
      ENGINE_LC1,
      ENGINE_HC1,
      ENGINE_HC2,
      ENGINE_HC4,
      ENGINE_HC6
  };
  string events[] = '{"MP", "MU", "PU", "PV", "PEM"};
  reset_dut();
  spaced(TRAIN_MISS, TARGET, TARGET_BASE);
  check(model_state(TARGET) == ENGINE_SD, "allocation enters SD in the model");
  compare("OFF allocation");
  foreach (states[s]) begin
    foreach (events[v]) begin
      for (
          int late = 0;
          late <= ((states[s] == ENGINE_AFD && events[v] inside {"MP", "MU"}) ? 1 : 0);
          late++
      ) begin
        engine_state_e prior;
        reset_dut();
        build_target(states[s]);
        prior = model_state(TARGET);
        apply_event(events[v], late);
        compare($sformatf("%s on %s%s", events[v], prior.name(), late ? " outside the window" : ""
                ));
        $display("INFO %s on %s%s: %s", events[v], prior.name(), late ? " (late)" : "",
                 model_state(TARGET).name());
      end
    end
  end
endtask

task automatic test_density();
  int a;
  reset_dut();
  spaced(TRAIN_MISS, 2, 64'h30_0000);
  for (int k = 0; k < 10; k++) spaced(TRAIN_MISS, 1, 64'h10_0000 + k);
  fill_dense(10, engines - 2);
  spaced(TRAIN_MISS, 2, 64'h30_0002);
  spaced(TRAIN_MISS, 2, 64'h30_0004);
  compare("two streams trained");
  check(model_state(1) == ENGINE_LC1 && model_state(2) == ENGINE_LC1,
        "both streams active in the model");
  a = model.find(1);
  for (int k = 0; k < 4; k++) begin
    spaced(TRAIN_MISS, 50, 64'h80_0000 + 64'h100 * k);
    compare($sformatf("unallocated miss %0d", k));
  end
  check(vif.engine_state[a] == ENGINE_LC1 && vif.engine_stream[a] == 1,
        "the denser stream keeps its engine");
  check(model.find(2) < 0, "the sparse stream lost its engine in the model");
  for (int e = 0; e < engines; e++) begin
    check(!(vif.engine_state[e] != ENGINE_OFF && vif.engine_stream[e] == 2),
          "the sparse stream lost its engine");
  end
  check(model.find(50) >= 0, "the new stream took the freed engine in the model");
endtask

task automatic test_affinity();
  longint base = 64'h40_0000;
  longint rebase = 64'h48_0000;
  reset_dut();
  spaced(TRAIN_MISS, 3, base);
  spaced(TRAIN_MISS, 3, base + 3);
  spaced(TRAIN_MISS, 3, base + 6);
  spaced(TRAIN_USE, 3, base + 9);
  spaced(TRAIN_USE, 3, base + 12);
  compare("trained to HC2");
  spaced(TRAIN_MISS, 3, base + 500);
  spaced(TRAIN_MISS, 3, base + 600);
  spaced(TRAIN_MISS, 3, base + 700);
  compare("dropped to AFD");
  check(model_state(3) == ENGINE_AFD, "three misses bring HC2 to AFD in the model");
  issued.delete();
  spaced(TRAIN_MISS, 3, rebase);
  compare("affine miss");
  check(vif.engine_state[model.find(3)] == ENGINE_HC1, "affine miss enters HC1 directly");
  check(issued.exists(3) && issued[3].size() > 0 && issued[3][0] == rebase + 3,
        "first prefetch after the rebase uses the old stride");
  compare_window(3, rebase + 3, "window after the rebase");
  spaced(TRAIN_USE, 3, rebase + 3);
  compare("resumed stream used");
  check(model_state(3) == ENGINE_HC2, "resumed stream climbs without detection");
endtask

task automatic test_distance();
  longint base = 64'h50_0000;
  longint line;
  reset_dut();
  latency_samples(100, 4);
  check(vif.latency == 16'd100, $sformatf("latency reads %0d, 100 expected", vif.latency));
  send(TRAIN_MISS, 4, base);
  idle(39);
  send(TRAIN_MISS, 4, base + 2);
  idle(39);
  issued.delete();
  send(TRAIN_MISS, 4, base + 4);
  idle(39);
  line = base + 4;
  for (int k = 0; k < 30; k++) begin
    line += 2;
    send(TRAIN_USE, 4, line);
    idle(39);
    compare_window(4, base + 6, $sformatf("use %0d at latency 100", k));
  end
  $display("INFO interval %0d latency %0d distance %0d", model.engine[model.find(4
           )].interval_x8 >> 3, model.latency_x8 >> 3, model.distance(model.find(4)));
  check(model.distance(model.find(4)) == 3, "model distance 3 at interval 40, latency 100");
  latency_samples(200, 40);
  for (int k = 0; k < 6; k++) begin
    line += 2;
    send(TRAIN_USE, 4, line);
    idle(39);
    compare_window(4, base + 6, $sformatf("use %0d at latency 200", k));
  end
  check(model.distance(model.find(4)) == 5, "model distance 5 at interval 40, latency 200");
  vif.ctrl.distance_max <= 6'd2;
  model.distance_max = 2;
  for (int k = 0; k < 6; k++) begin
    line += 2;
    send(TRAIN_USE, 4, line);
    idle(39);
    compare_window(4, base + 6, $sformatf("use %0d with a maximum of 2", k));
  end
  compare("distance");
endtask

// one event a cycle in bursts, compared at quiet points
task automatic test_random(bit allow_pem);
  int unsigned streams = allow_pem ? engines + 3 : ((engines < 6) ? engines : 6);
  longint stride[] = new[streams];
  longint position[] = new[streams];
  int unsigned rounds = allow_pem ? 400 : 600;
  reset_dut();
  ready_percent = 70;
  foreach (stride[s]) begin
    int unsigned pick = $urandom_range(5);
    stride[s]   = (pick == 5) ? -3 : pick + 1;
    position[s] = 64'h100_0000 + s * 64'h10_0000;
  end
  for (int r = 0; r < rounds; r++) begin
    int unsigned burst = allow_pem ? 1 : $urandom_range(6, 1);
    for (int k = 0; k < burst; k++) begin
      int unsigned s = $urandom_range(streams - 1);
      int unsigned roll = $urandom_range(99);
      int e = model.find(s + 1);
      longint guess = (e >= 0) ? model.engine[e].predicted : position[s] + stride[s];
      if (roll < 45) begin
        position[s] += stride[s];
        send(TRAIN_MISS, s + 1, position[s]);
      end else if (roll < 60) begin
        send(TRAIN_MISS, s + 1, position[s] + $urandom_range(4000, 100));
      end else if (roll < 80) begin
        position[s] = guess;
        send(TRAIN_USE, s + 1, guess);
      end else if (roll < 85) begin
        send(TRAIN_MERGE, s + 1, guess);
      end else if (roll < 92) begin
        send(TRAIN_UNUSED, s + 1, guess + stride[s]);
      end else begin
        send((roll < 96) ? TRAIN_USE : TRAIN_MERGE, s + 1, guess, PF_SRC_WALKER);
      end
    end
    idle(12);
    compare($sformatf("round %0d", r));
    if (errors > 10) break;
  end
  ready_percent = 100;
  idle(20);
  check(count_sum["used"] == model.taken_by_kind[TRAIN_USE], "used count");
  check(count_sum["late"] == model.taken_by_kind[TRAIN_MERGE], "late count");
  check(count_sum["unused"] == model.taken_by_kind[TRAIN_UNUSED], "unused count");
  check(count_sum["miss"] == model.taken_by_kind[TRAIN_MISS], "demand miss count");
  check(count_sum["dropped"] == 0, "no drops at one event a cycle");
  check(walker_uses_seen == model.walker_uses, $sformatf(
        "%0d walker uses forwarded, %0d expected", walker_uses_seen, model.walker_uses));
  check(vif.timestamp == TIMESTAMP_W'(model.timestamp), "timestamp counts events taken");
endtask

// every bank at once: what is not taken is dropped and counted
task automatic test_drops();
  int unsigned prior;
  reset_dut();
  prior = vif.timestamp;
  for (int c = 0; c < 10; c++) begin
    for (int b = 0; b < banks; b++) begin
      vif.train_valid[b]  <= 1'b1;
      vif.train[b].kind   <= TRAIN_UNUSED;
      vif.train[b].source <= PF_SRC_STRIDE;
      vif.train[b].stream <= STREAM_ID_W'(40 + b);
      vif.train[b].line   <= LINE_ADDR_W'(b);
    end
    @(posedge vif.clk);
  end
  vif.train_valid <= '0;
  idle(60);
  check(count_sum["dropped"] + (vif.timestamp - prior) == 10 * banks, $sformatf(
        "%0d dropped and %0d taken of %0d", count_sum["dropped"], vif.timestamp - prior, 10 * banks
        ));
  if (banks > 1) begin
    check(count_sum["dropped"] > 0, "a burst on every bank overflows the queues");
  end else begin
    check(count_sum["dropped"] == 0, "one bank at one event a cycle never drops");
  end
  check(count_sum["unused"] == 10 * banks, "events counted prior the queues");
endtask

task automatic test_disable();
  reset_dut();
  spaced(TRAIN_MISS, 5, 64'h60_0000);
  spaced(TRAIN_MISS, 5, 64'h60_0001);
  compare("active prior disable");
  vif.ctrl.stride_en <= 1'b0;
  model.reset();
  idle(4);
  issued.delete();
  spaced(TRAIN_MISS, 5, 64'h60_0002);
  idle(20);
  for (int e = 0; e < engines; e++) begin
    check(vif.engine_state[e] == ENGINE_OFF, "engines off while disabled");
  end
  check(!issued.exists(5), "no prefetch while disabled");
endtask

// reset in mid-traffic, then an event in the first cycle after it
task automatic test_reset();
  reset_dut();
  ready_percent = 50;
  for (int k = 0; k < 120; k++) begin
    int unsigned stream = $urandom_range(4, 1);
    send((k % 3 == 2) ? TRAIN_USE : TRAIN_MISS, stream, 64'h70_0000 * stream + k / 2);
  end
  vif.rst_n <= 1'b0;
  for (int c = 0; c < 4; c++) begin
    for (int b = 0; b < banks; b++) begin
      vif.train_valid[b]  <= 1'b1;
      vif.train[b].kind   <= TRAIN_MISS;
      vif.train[b].stream <= STREAM_ID_W'(30 + b);
      vif.train[b].line   <= LINE_ADDR_W'(b);
    end
    @(posedge vif.clk);
    #1;
    if (c > 0) begin
      check(vif.pf_valid == '0, "no prefetch offered in reset");
      check(!vif.use_valid && vif.count == '0, "no use or count in reset");
    end
  end
  vif.train_valid <= '0;
  vif.rst_n <= 1'b1;
  model.reset();
  issued.delete();
  send(TRAIN_MISS, 9, 64'h7f_0000);
  idle(12);
  compare("after reset");
  check(model.find(9) >= 0 && vif.timestamp == 1, "the first event after reset is taken alone");
endtask

// issue and hidden-latency samples from every bank at once, summed each cycle
task automatic test_counters();
  longint issued_sent = 0;
  longint hidden_sent = 0;
  reset_dut();
  for (int c = 0; c < 300; c++) begin
    for (int b = 0; b < banks; b++) begin
      bit issue = $urandom_range(1);
      bit hide = $urandom_range(1);
      int unsigned cycles = (c % 50 == 0) ? 16'hffff : $urandom_range(400);
      vif.issued[b] <= issue;
      vif.hidden_valid[b] <= hide;
      vif.hidden_cycles[b] <= CYCLE_W'(cycles);
      issued_sent += issue;
      if (hide) hidden_sent += cycles;
    end
    @(posedge vif.clk);
  end
  vif.issued <= '0;
  vif.hidden_valid <= '0;
  idle(6);
  check(count_sum["issued"] == issued_sent, $sformatf(
        "%0d issued counted, %0d sent", count_sum["issued"], issued_sent));
  check(count_sum["hidden"] == hidden_sent, $sformatf(
        "%0d hidden cycles counted, %0d sent", count_sum["hidden"], hidden_sent));
endtask

task automatic run(string name);
  fork
    monitor();
  join_none
  case (name)
    "fsm_table": test_fsm_table();
    "density": test_density();
    "affinity": test_affinity();
    "distance": test_distance();
    "random": test_random(0);
    "random_pem": test_random(1);
    "drops": test_drops();
    "disable": test_disable();
    "reset": test_reset();
    "counters": test_counters();
    default: error($sformatf("no test named %s", name));
  endcase
endtask
