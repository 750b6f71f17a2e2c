typedef struct {
  probe_t probe;
  longint due;
} walker_probe_wait_t;

// hinted structures walked one at a time against sea_walker_ref, with a bank stand-in that
// answers probes out of order
class sea_walker_check;
  virtual sea_pf_walker_tb_if vif;
  int unsigned                ports;
  int unsigned                banks;
  int unsigned                walkers;
  sea_walker_ref              model;
  int unsigned                errors;
  int unsigned                checks;
  longint                     cycle;
  int unsigned                ready_percent;

  walker_probe_wait_t         waiting             [MAX_BANKS] [$];
  bit                         answering           [MAX_BANKS];
  string                      seen_probes         [        $];
  string                      seen_prefetches     [        $];
  longint                     dropped_sum;
  int unsigned                wrong_bank;
  int unsigned                wrong_source;
  bit                         used_lines[longint];
  int unsigned                total[string];

  function new(virtual sea_pf_walker_tb_if vif, int unsigned ports, int unsigned banks,
               int unsigned walkers);
    this.vif = vif;
    this.ports = ports;
    this.banks = banks;
    this.walkers = walkers;
    model = new();
    ready_percent = 100;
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

  task automatic reset_dut();
    vif.rst_n <= 1'b0;
    vif.hint_valid <= '0;
    vif.answer_valid <= '0;
    vif.use_valid <= 1'b0;
    vif.probe_ready <= '1;
    vif.pf_ready <= '1;
    vif.ctrl <= '0;
    vif.ctrl.walk_en <= 1'b1;
    vif.ctrl.reserve <= 8'd4;
    vif.ctrl.walk_timeout <= 8'd255;
    vif.ctrl.distance_max <= 6'd16;
    vif.ctrl.affinity <= 8'd200;
    vif.ctrl.host_window.base <= PAGE_W'(model.host_base);
    vif.ctrl.host_window.limit <= PAGE_W'(model.host_limit);
    repeat (4) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    @(posedge vif.clk);
  endtask

  // probes, prefetches, answers and counters
  task automatic monitor();
    forever begin
      @(posedge vif.clk);
      cycle++;
      for (int b = 0; b < banks; b++) begin
        if (vif.probe_valid[b] && vif.probe_ready[b]) begin
          walker_probe_wait_t entry;
          probe_t probe = vif.probe[b];
          seen_probes.push_back(sea_walker_ref::probe_key(
                                longint'(probe.line), probe.word, probe.stream));
          if (bank_of(probe.line) != b) wrong_bank++;
          entry.probe = probe;
          entry.due   = cycle + $urandom_range(1, 24);
          waiting[b].push_back(entry);
        end
        if (vif.pf_valid[b] && vif.pf_ready[b]) begin
          seen_prefetches.push_back(sea_walker_ref::prefetch_key(
                                    longint'(vif.pf_req[b].line), vif.pf_req[b].stream));
          if (bank_of(vif.pf_req[b].line) != b) wrong_bank++;
          if (vif.pf_req[b].source != PF_SRC_WALKER) wrong_source++;
        end
        if (vif.answer_valid[b] && vif.answer_ready[b]) begin
          vif.answer_valid[b] <= 1'b0;
          answering[b] = 1'b0;
        end
        if (!answering[b]) begin
          // any due probe, so answers leave out of order
          int due[$] = waiting[b].find_index(x) with (x.due <= cycle);
          if (due.size() > 0) begin
            int pick = due[$urandom_range(due.size()-1)];
            answer_t answer;
            longint address;
            answer.tag = waiting[b][pick].probe.tag;
            address = (longint'(waiting[b][pick].probe.line) << 6) +
                longint'(waiting[b][pick].probe.word) * 8;
            if (model.dropped_line.exists(address >> 6)) begin
              answer.status = ANSWER_DROPPED;
              answer.word   = '0;
            end else begin
              answer.status = ANSWER_OK;
              answer.word   = model.word_at(address);
            end
            waiting[b].delete(pick);
            vif.answer[b] <= answer;
            vif.answer_valid[b] <= 1'b1;
            answering[b] = 1'b1;
          end
        end
        vif.probe_ready[b] <= ($urandom_range(99) < ready_percent);
        vif.pf_ready[b] <= ($urandom_range(99) < ready_percent);
      end
      if (vif.rst_n) dropped_sum += vif.count.dropped;
    end
  endtask

  task automatic send_hint(longint base, longint offsets[$], int unsigned depth,
                           int unsigned stream);
    int unsigned port = $urandom_range(ports - 1);
    logic [HINT_W-1:0] descriptor = '0;
    descriptor[63:0] = 64'(base);
    foreach (offsets[i]) descriptor[64+16*i+:16] = 16'(offsets[i]);
    descriptor[130:128] = 3'(offsets.size());
    descriptor[139:136] = 4'(depth);
    vif.hint_valid[port] <= 1'b1;
    vif.hint_descriptor[port] <= descriptor;
    vif.hint_stream[port] <= STREAM_ID_W'(stream);
    do @(posedge vif.clk); while (!vif.hint_ready[port]);
    vif.hint_valid[port] <= 1'b0;
    model.start(base, offsets, depth, stream);
  endtask

  task automatic send_use(int unsigned stream, longint line);
    vif.use_valid  <= 1'b1;
    vif.use_stream <= STREAM_ID_W'(stream);
    vif.use_line   <= LINE_ADDR_W'(line);
    @(posedge vif.clk);
    vif.use_valid <= 1'b0;
    model.use_line(line);
  endtask

  task automatic settle();
    int unsigned quiet = 0;
    repeat (20) @(posedge vif.clk);
    while (quiet < 40) begin
      bit busy = (vif.probe_valid != '0) || (vif.pf_valid != '0) || (vif.answer_valid != '0);
      for (int b = 0; b < banks; b++) busy |= waiting[b].size() != 0;
      @(posedge vif.clk);
      quiet = busy ? 0 : quiet + 1;
    end
  endtask

  function void compare(string where);
    string expected[$] = model.probes;
    string observed[$] = seen_probes;
    expected.sort();
    observed.sort();
    checks++;
    if (expected != observed) begin
      error($sformatf("%s: probes %p, model %p", where, observed, expected));
    end
    expected = model.prefetches;
    observed = seen_prefetches;
    expected.sort();
    observed.sort();
    checks++;
    if (expected != observed) begin
      error($sformatf("%s: prefetches %p, model %p", where, observed, expected));
    end
    check(dropped_sum == model.dropped, $sformatf(
          "%s: %0d pointers counted dropped, model %0d", where, dropped_sum, model.dropped));
    check(wrong_bank == 0 && wrong_source == 0, $sformatf(
          "%s: %0d requests on the wrong bank, %0d without the walker source",
          where,
          wrong_bank,
          wrong_source
          ));
    total["probes"] += model.probes.size();
    total["prefetches"] += model.prefetches.size();
    total["dropped"] += model.dropped;
    model.probes.delete();
    model.prefetches.delete();
    model.dropped = 0;
    seen_probes.delete();
    seen_prefetches.delete();
    dropped_sum = 0;
  endfunction

  // a node address inside the window that no structure uses yet
  function longint fresh_node();
    longint line;
    do begin
      line = (model.host_base << 6) + $urandom_range(1 << 16);
    end while (used_lines.exists(
        line
    ) || used_lines.exists(
        line + 1
    ));
    used_lines[line]   = 1'b1;
    used_lines[line+1] = 1'b1;
    return (line << 6) + 8 * $urandom_range(3);
  endfunction

  // an out-of-map pointer, a null or a payload word that is neither
  function logic [63:0] filler();
    case ($urandom_range(
        3
    ))
      0: return 64'hdead_0000_0000_0000 | 64'($urandom);
      1: return 64'd0;
      2: return {16'd0, 48'((model.host_limit + 64'($urandom_range(1000))) << 12)};
      default: return 64'd0;
    endcase
  endfunction

  // nodes with fan-out pointers at offsets 0, 8 and so on; the first fan-out are the links
  task automatic one_structure(int unsigned walk, bit allow_uses);
    int unsigned fanout = $urandom_range(1, 3);
    int unsigned levels = (fanout == 1) ? $urandom_range(
        1, 20
    ) : (fanout == 2) ? $urandom_range(
        1, 4
    ) : $urandom_range(
        1, 3
    );
    int unsigned count = $urandom_range(fanout, 4);
    int unsigned depth = $urandom_range(1, 15);
    int unsigned stream = $urandom_range(63);
    longint nodes[$];
    int level_of[$];
    longint offsets[$];
    int first_of_level = 0;
    nodes.push_back(fresh_node());
    level_of.push_back(0);
    for (int i = 0; i < nodes.size(); i++) begin
      for (int k = 0; k < int'(count); k++) begin
        logic [63:0] value = filler();
        if (k < int'(fanout) && level_of[i] + 1 < int'(levels) && $urandom_range(9) != 0) begin
          nodes.push_back(fresh_node());
          level_of.push_back(level_of[i] + 1);
          value = 64'(nodes[$]);
        end
        model.write_word(nodes[i] + 8 * k, value);
      end
    end
    for (int k = 0; k < int'(count); k++) offsets.push_back(8 * k);
    // a few nodes whose probes the bank drops
    foreach (nodes[i]) begin
      if (i > 0 && $urandom_range(15) == 0) model.dropped_line[nodes[i]>>6] = 1'b1;
    end
    send_hint(nodes[0], offsets, depth, stream);
    settle();
    compare($sformatf(
            "walk %0d (fan-out %0d, %0d nodes, %0d offsets, depth %0d)",
            walk,
            fanout,
            nodes.size(),
            count,
            depth
            ));
    // uses of list nodes move the depth limit on
    if (allow_uses && fanout == 1 && nodes.size() > depth + 1) begin
      for (int k = 1; k < nodes.size(); k += $urandom_range(1, 4)) begin
        if (k > model.last_used + int'(depth)) break;
        send_use(stream, nodes[k] >> 6);
        settle();
        compare($sformatf("walk %0d after a use at level %0d", walk, k));
      end
    end
    // a walk that still holds nodes at its depth limit ends on the idle timeout, so every walk
    // has ended before the next hint
    foreach (nodes[i]) model.dropped_line.delete(nodes[i] >> 6);
    if (model.frontier.size() > 0)
      repeat (int'(vif.ctrl.walk_timeout) * 16 + 50) @(posedge vif.clk);
    else repeat (50) @(posedge vif.clk);
  endtask

  task automatic run(string name);
    model.host_base  = 64'h100;
    model.host_limit = 64'h10_0000;
    fork
      monitor();
    join_none
    reset_dut();
    vif.ctrl.walk_timeout <= 8'd128;
    @(posedge vif.clk);
    case (name)
      "indep_walk": for (int w = 0; w < 60; w++) one_structure(w, 1'b0);
      "indep_uses": for (int w = 0; w < 60; w++) one_structure(w, 1'b1);
      "indep_backpressure": begin
        ready_percent = 50;
        for (int w = 0; w < 60; w++) one_structure(w, 1'b1);
      end
      default: error($sformatf("unknown test %s", name));
    endcase
    $display("INFO %0d probes, %0d prefetches, %0d pointers dropped", total["probes"],
             total["prefetches"], total["dropped"]);
    check(total["probes"] > 0 && total["prefetches"] > 0 && total["dropped"] > 0,
          "the walks reached no prefetch or no dropped pointer");
  endtask
endclass
