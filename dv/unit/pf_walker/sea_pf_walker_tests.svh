task automatic wait_quiet(int unsigned cycles = 300);
  int unsigned seen = probes.size() + prefetches.size();
  int unsigned still = 0;
  while (still < cycles) begin
    idle(10);
    if (probes.size() + prefetches.size() == seen) still += 10;
    else begin
      seen  = probes.size() + prefetches.size();
      still = 0;
    end
  end
endtask

// the engine walks the list, using each node a while after it was prefetched
task automatic test_list();
  sea_walk_structure s = build_list(7, 24, 8, 4);
  longint node = s.root;
  int unsigned used_level = 0;
  s.expect_walk(memory, 1000);
  hint(s);
  for (int k = 1; k < 24; k++) begin
    int unsigned waited = 0;
    node = memory.read(node + 8);
    while (!prefetched(
        7, node >> 6
    ) && waited < 2000) begin
      idle(1);
      waited++;
    end
    check(waited < 2000, $sformatf("node %0d prefetched", k));
    foreach (prefetches[i]) begin
      if (prefetches[i].stream == 7) begin
        int lvl = -1;
        foreach (s.level[n]) if ((n >> 6) == prefetches[i].line) lvl = s.level[n];
        checks++;
        if (lvl > int'(used_level + s.depth)) begin
          error($sformatf("level %0d prefetched with level %0d used", lvl, used_level));
        end
      end
    end
    idle(48);
    send_use(7, node >> 6);
    used_level = k;
  end
  wait_quiet();
  check_prefetches(s, 1);
  check_probes(s);
  foreach (s.order[k]) begin
    check(k < prefetches.size() && prefetches[k].line == (s.order[k] >> 6), $sformatf(
          "list node %0d prefetched in order", k + 1));
  end
endtask

task automatic test_tree();
  sea_walk_structure s = build_tree(9, 4, 2, 15);
  s.expect_walk(memory, 15);
  hint(s);
  wait_quiet();
  check_prefetches(s, 1);
  check_probes(s);
  check(dropped == 0, "nothing dropped in a full binary tree");
endtask

// nulls and pointers outside the map end their branches; the latter are counted
task automatic test_null_unmapped();
  sea_walk_structure s = build_tree(11, 4, 2, 15, 25, 20);
  s.expect_walk(memory, 15);
  $display("INFO %0d nodes, %0d unmapped pointers", s.order.size(), s.unmapped);
  hint(s);
  wait_quiet();
  check_prefetches(s, 1);
  check_probes(s);
  check(dropped == s.unmapped, $sformatf(
        "%0d drops counted, %0d unmapped pointers", dropped, s.unmapped));
endtask

// poisoned and dropped answers end their branches without a count
task automatic test_answer_errors();
  sea_walk_structure s = build_tree(12, 3, 2, 15);
  longint left = memory.read(s.root + 8);
  longint right = memory.read(s.root + 16);
  memory.status_of_line[left>>6]  = ANSWER_POISON;
  memory.status_of_line[right>>6] = ANSWER_DROPPED;
  s.expect_walk(memory, 15);
  hint(s);
  wait_quiet();
  check_prefetches(s, 1);
  check_probes(s);
  check(s.order.size() == 2, "only the two root children are reachable");
  check(dropped == 0, "error answers are not counted");
endtask

task automatic test_depth();
  sea_walk_structure s = build_list(13, 12, 16, 3);
  int unsigned count;
  longint node;
  s.expect_walk(memory, 3);
  hint(s);
  wait_quiet();
  check_prefetches(s, 1);
  count = prefetches.size();
  check(count == 3, $sformatf("%0d nodes prefetched with depth 3 and no use", count));
  node = memory.read(memory.read(s.root + 16) + 16);
  send_use(13, node >> 6);
  wait_quiet();
  s.expect_walk(memory, 5);
  check_prefetches(s, 1);
  check(prefetches.size() == 5, $sformatf(
        "%0d nodes prefetched after a use of level 2", prefetches.size()));
  check_probes(s);
endtask

// every walker waits on its depth; a further hint starts once one times out
task automatic test_timeout();
  sea_walk_structure s;
  longint start;
  longint first = -1;
  vif.ctrl.walk_timeout = 8'd4;
  for (int w = 0; w < walkers; w++) begin
    s = build_list(20 + w, 10, 8, 1);
    hint(s);
    if (w == 0) start = cycle;
  end
  s = build_list(40, 3, 8, 15);
  s.expect_walk(memory, 15);
  delay_min = 2;
  delay_max = 8;
  hint(s);
  idle(200);
  foreach (probes[i]) begin
    if (probes[i].stream == 40 && first < 0) first = probes[i].cycle;
  end
  check(first >= 0, "the waiting hint was served");
  check(
      first >= start + 64, $sformatf(
      "served %0d cycles after the first walk started, %0d %s", first - start, 64, "is the timeout"
      ));
  // the idle count starts again at the walk's last answer, up to 40 cycles after its probe
  check(first <= start + 64 + 40 + 40, $sformatf(
        "served %0d cycles after the first walk started", first - start));
  wait_quiet();
  check_prefetches(s, 1);
endtask

// a new hint on the stream drops the old walk
task automatic test_replace();
  sea_walk_structure first = build_list(5, 40, 8, 15);
  sea_walk_structure second = build_list(5, 6, 24, 15);
  longint switched = -1;
  delay_min = 20;
  delay_max = 60;
  first.expect_walk(memory, 15);
  second.expect_walk(memory, 15);
  hint(first);
  idle(300);
  hint(second);
  wait_quiet();
  foreach (probes[i]) begin
    if (switched < 0 && probes[i].line == second.root >> 6) switched = probes[i].cycle;
  end
  check(switched >= 0, "the new walk probed its root");
  foreach (probes[i]) begin
    if (probes[i].cycle > switched) begin
      checks++;
      if (probes[i].word != 3)
        error($sformatf("old walk probed line %0h after the new hint", probes[i].line));
    end
  end
  check_prefetches(second, 1, switched);
  check_probes(second, switched);
  check(prefetches.size() > 1, "the first walk made progress before it was replaced");
endtask

// four pointers a node: the frontier overflows, and what it drops is counted
task automatic test_overflow();
  sea_walk_structure s = build_tree(14, 4, 4, 15);
  int unsigned expanded = 0;
  bit probed[longint];
  s.expect_walk(memory, 15);
  delay_min = 30;
  delay_max = 80;
  hint(s);
  wait_quiet(500);
  check_prefetches(s, 0);
  check_probes(s);
  foreach (probes[i]) begin
    if (probes[i].line != (s.root >> 6)) probed[probes[i].line] = 1;
  end
  expanded = probed.num();
  $display("INFO %0d prefetched, %0d expanded, %0d dropped", prefetches.size(), expanded, dropped);
  check(dropped > 0, "a wide tree overflows the frontier");
  check(dropped == prefetches.size() - expanded, $sformatf(
        "%0d dropped, %0d prefetched, %0d expanded", dropped, prefetches.size(), expanded));
endtask

// disabled, malformed and queue-full hints
task automatic test_hint_drops();
  sea_walk_structure s = build_list(15, 4, 8, 15);
  bit [HINT_W-1:0] bad;
  vif.ctrl.walk_en = 1'b0;
  hint(s);
  idle(50);
  check(probes.size() == 0 && dropped == 0, "a hint while disabled is dropped, not counted");
  vif.ctrl.walk_en = 1'b1;
  idle(4);
  bad = s.descriptor();
  bad[128+:3] = 0;
  send_hint(15, bad);
  bad = s.descriptor();
  bad[136+:4] = 0;
  send_hint(15, bad);
  bad = s.descriptor();
  bad[64+:16] = 12;
  send_hint(15, bad);
  bad = s.descriptor();
  bad[200] = 1'b1;
  send_hint(15, bad);
  idle(50);
  check(probes.size() == 0, "malformed hints start nothing");
  check(dropped == 4, $sformatf("%0d of 4 malformed hints counted", dropped));
  for (int w = 0; w < walkers; w++) begin
    sea_walk_structure busy = build_list(20 + w, 10, 8, 1);
    hint(busy);
  end
  // the queue holds four hints a port
  for (int h = 0; h < 4 * ports + 2; h++) begin
    sea_walk_structure waiting = build_list(30 + h, 3, 8, 1);
    hint(waiting);
  end
  idle(20);
  check(dropped == 4 + 2, $sformatf(
        "%0d dropped, 2 expected beyond the %0d queued", dropped - 4, 4 * ports));
endtask

// concurrent walks of lists and trees
task automatic test_random();
  sea_walk_structure s[$];
  probe_ready_percent = $urandom_range(100, 50);
  pf_ready_percent = $urandom_range(100, 50);
  for (int w = 0; w < walkers; w++) begin
    sea_walk_structure one;
    if ($urandom_range(1))
      one = build_list(w + 1, $urandom_range(30, 4), 8 * $urandom_range(7), 15);
    else one = build_tree(w + 1, $urandom_range(4, 2), 2, 15, 15, 5);
    one.expect_walk(memory, 15);
    s.push_back(one);
  end
  fork
    begin
      foreach (s[i]) begin
        hint(s[i]);
        idle($urandom_range(30));
      end
    end
  join
  wait_quiet(400);
  foreach (s[i]) begin
    check_prefetches(s[i], 1);
    check_probes(s[i]);
  end
  begin
    int unsigned unmapped = 0;
    foreach (s[i]) unmapped += s[i].unmapped;
    check(dropped == unmapped, $sformatf("%0d dropped, %0d unmapped pointers", dropped, unmapped));
  end
endtask

// reset in mid-walk with a hint offered, then a hint in the first cycle after it
task automatic test_reset();
  sea_walk_structure s[$];
  sea_walk_structure after;
  for (int w = 0; w < walkers; w++) begin
    sea_walk_structure one = build_tree(w + 1, 4, 2, 15);
    hint(one);
  end
  idle(60);
  @(negedge vif.clk);
  vif.rst_n = 1'b0;
  vif.hint_valid[0] = 1'b1;
  vif.hint_stream[0] = 6'd50;
  vif.hint_descriptor[0] = build_list(50, 3, 8, 15).descriptor();
  for (int c = 0; c < 4; c++) begin
    @(negedge vif.clk);
    #1;
    if (c > 0) begin
      check(vif.probe_valid == '0 && vif.pf_valid == '0, "no probe or prefetch offered in reset");
      check(vif.hint_ready == '0 && vif.answer_ready == '0, "nothing accepted in reset");
      check(vif.count == '0, "no count in reset");
    end
  end
  vif.hint_valid[0] = 1'b0;
  after = build_list(51, 5, 16, 15);
  after.expect_walk(memory, 15);
  probes.delete();
  prefetches.delete();
  dropped = 0;
  vif.rst_n = 1'b1;
  vif.hint_valid[0] = 1'b1;
  vif.hint_stream[0] = 6'd51;
  vif.hint_descriptor[0] = after.descriptor();
  #1;
  check(vif.hint_ready[0], "a hint is taken in the first cycle after reset");
  @(negedge vif.clk);
  vif.hint_valid[0] = 1'b0;
  wait_quiet();
  check_prefetches(after, 1);
  check_probes(after);
  foreach (probes[i]) check(probes[i].stream == 51, "no walk survives the reset");
endtask

task automatic run(string name);
  reset_dut();
  fork
    monitor();
  join_none
  for (int b = 0; b < banks; b++) begin
    automatic int unsigned index = b;
    fork
      bank(index);
    join_none
  end
  idle(2);
  case (name)
    "list": test_list();
    "tree": test_tree();
    "null_unmapped": test_null_unmapped();
    "answer_errors": test_answer_errors();
    "depth": test_depth();
    "timeout": test_timeout();
    "replace": test_replace();
    "overflow": test_overflow();
    "hint_drops": test_hint_drops();
    "random": test_random();
    "reset": test_reset();
    default: error($sformatf("no test named %s", name));
  endcase
endtask
