typedef struct {
  longint      cycle;
  int unsigned stream;
  longint      line;
  int unsigned word;
} sea_walk_seen_t;

typedef struct {
  longint  ready_cycle;
  answer_t answer;
} sea_walk_pending_t;

class sea_walker_env;
  localparam longint HOST_BASE_PAGE = 64'h1_0000;
  localparam longint HOST_PAGES = 64'h4000;
  localparam longint DEV_BASE_PAGE = 64'h40_0000;
  localparam longint DEV_PAGES = 64'h4000;

  virtual sea_pf_walker_tb_if vif;
  int unsigned                ports;
  int unsigned                banks;
  int unsigned                walkers;
  sea_walk_memory             memory;
  int unsigned                errors;
  int unsigned                checks;
  longint                     cycle;
  int unsigned                probe_ready_percent;
  int unsigned                pf_ready_percent;
  int unsigned                delay_min;
  int unsigned                delay_max;
  sea_walk_seen_t             probes              [$];
  sea_walk_seen_t             prefetches          [$];
  int unsigned                dropped;
  bit                         used_node[longint];

  function new(virtual sea_pf_walker_tb_if vif, int unsigned ports, int unsigned banks,
               int unsigned walkers);
    this.vif = vif;
    this.ports = ports;
    this.banks = banks;
    this.walkers = walkers;
    memory = new();
    memory.host_window.base = HOST_BASE_PAGE;
    memory.host_window.limit = HOST_BASE_PAGE + HOST_PAGES;
    memory.dev_window.base = DEV_BASE_PAGE;
    memory.dev_window.limit = DEV_BASE_PAGE + DEV_PAGES;
    probe_ready_percent = 80;
    pf_ready_percent = 80;
    delay_min = 2;
    delay_max = 40;
  endfunction

  function void error(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function void check(bit condition, string text);
    checks++;
    if (!condition) error(text);
  endfunction

  task automatic reset_dut();
    vif.rst_n = 1'b0;
    vif.hint_valid = '0;
    vif.answer_valid = '0;
    vif.use_valid = 1'b0;
    vif.probe_ready = '0;
    vif.pf_ready = '0;
    vif.ctrl = '0;
    vif.ctrl.walk_en = 1'b1;
    vif.ctrl.walk_timeout = 8'd64;
    vif.ctrl.host_window = memory.host_window;
    vif.ctrl.dev_window = memory.dev_window;
    repeat (4) @(negedge vif.clk);
    vif.rst_n = 1'b1;
  endtask

  // a node: a free 64-byte line in one of the windows
  function longint new_node(bit device = 0);
    longint address;
    do begin
      longint page = device ? DEV_BASE_PAGE + $urandom_range(
          DEV_PAGES - 1
      ) : HOST_BASE_PAGE + $urandom_range(
          HOST_PAGES - 1
      );
      address = (page << 12) + 64 * $urandom_range(63);
    end while (memory.word.exists(
        address
    ) || memory.word.exists(
        address + 8
    ));
    memory.word[address] = 64'h0;
    return address;
  endfunction

  function sea_walk_structure build_list(int unsigned stream, int unsigned nodes,
                                         int unsigned offset, int unsigned depth);
    sea_walk_structure s = new();
    longint node;
    s.stream = stream;
    s.offsets.push_back(offset);
    s.depth = depth;
    s.root = new_node();
    node = s.root;
    for (int k = 1; k < nodes; k++) begin
      longint next = new_node($urandom_range(3) == 0);
      memory.word[node+offset] = next;
      node = next;
    end
    memory.word[node+offset] = 0;
    return s;
  endfunction

  // a tree; a child is null or points outside the map with the given chances
  function void grow(longint node, sea_walk_structure s, int unsigned levels,
                     int unsigned null_percent, int unsigned unmapped_percent);
    foreach (s.offsets[i]) begin
      int unsigned roll = $urandom_range(99);
      if (levels == 0 || roll < null_percent) begin
        memory.word[node+s.offsets[i]] = 0;
      end else if (roll < null_percent + unmapped_percent) begin
        memory.word[node+s.offsets[i]] = ($urandom_range(1) == 0) ? 64'h20_0000_0040 :
            64'hdead_0000_1000_0000;
      end else begin
        longint child = new_node($urandom_range(3) == 0);
        memory.word[node+s.offsets[i]] = child;
        grow(child, s, levels - 1, null_percent, unmapped_percent);
      end
    end
  endfunction

  function sea_walk_structure build_tree(
      int unsigned stream, int unsigned levels, int unsigned pointers, int unsigned depth,
      int unsigned null_percent = 0, int unsigned unmapped_percent = 0);
    sea_walk_structure s = new();
    s.stream = stream;
    for (int i = 0; i < pointers; i++) s.offsets.push_back(8 + 8 * i);
    s.depth = depth;
    s.root  = new_node();
    grow(s.root, s, levels, null_percent, unmapped_percent);
    return s;
  endfunction

  // banks: accept probes, answer them from memory after a random delay, in any order
  task automatic bank(int unsigned b);
    sea_walk_pending_t pending[$];
    bit presenting = 0;
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        pending.delete();
        presenting = 0;
        continue;
      end
      vif.probe_ready[b] = ($urandom_range(99) < probe_ready_percent);
      if (!presenting) begin
        int ready[$] = pending.find_index() with (item.ready_cycle <= cycle);
        vif.answer_valid[b] = 1'b0;
        if (ready.size() > 0) begin
          int pick = ready[$urandom_range(ready.size()-1)];
          vif.answer[b] = pending[pick].answer;
          vif.answer_valid[b] = 1'b1;
          pending.delete(pick);
          presenting = 1;
        end
      end
      #1;
      if (presenting && vif.answer_ready[b]) presenting = 0;
      if (vif.probe_valid[b] && vif.probe_ready[b]) begin
        sea_walk_pending_t item;
        probe_t probe = vif.probe[b];
        longint address = {probe.line, probe.word, 3'b000};
        item.ready_cycle = cycle + $urandom_range(delay_max, delay_min);
        item.answer.tag = probe.tag;
        item.answer.status = memory.status(probe.line);
        item.answer.word = (item.answer.status == ANSWER_OK) ? memory.read(address) : '0;
        pending.push_back(item);
      end
    end
  endtask

  // probe, prefetch and counter monitor; records handshakes of the coming edge
  task automatic monitor();
    forever begin
      @(negedge vif.clk);
      cycle++;
      for (int b = 0; b < banks; b++) begin
        vif.pf_ready[b] = ($urandom_range(99) < pf_ready_percent);
      end
      #1;
      if (!vif.rst_n) continue;
      for (int b = 0; b < banks; b++) begin
        if (vif.probe_valid[b] && vif.probe_ready[b]) begin
          probes.push_back('{cycle, vif.probe[b].stream, vif.probe[b].line, vif.probe[b].word});
        end
        if (vif.pf_valid[b] && vif.pf_ready[b]) begin
          prefetches.push_back('{cycle, vif.pf_req[b].stream, vif.pf_req[b].line, 0});
        end
      end
      dropped += vif.count.dropped;
    end
  endtask

  task automatic send_hint(int unsigned stream, bit [HINT_W-1:0] descriptor, int port = -1);
    int unsigned p = (port < 0) ? $urandom_range(ports - 1) : port;
    @(negedge vif.clk);
    vif.hint_valid[p] = 1'b1;
    vif.hint_stream[p] = STREAM_ID_W'(stream);
    vif.hint_descriptor[p] = descriptor;
    #1;
    while (!vif.hint_ready[p]) begin
      @(negedge vif.clk);
      #1;
    end
    @(negedge vif.clk);
    vif.hint_valid[p] = 1'b0;
  endtask

  task automatic hint(sea_walk_structure s, int port = -1);
    send_hint(s.stream, s.descriptor(), port);
  endtask

  task automatic send_use(int unsigned stream, longint line);
    @(negedge vif.clk);
    vif.use_valid  = 1'b1;
    vif.use_stream = STREAM_ID_W'(stream);
    vif.use_line   = LINE_ADDR_W'(line);
    @(negedge vif.clk);
    vif.use_valid = 1'b0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge vif.clk);
  endtask

  function bit prefetched(int unsigned stream, longint line);
    foreach (prefetches[i]) begin
      if (prefetches[i].stream == stream && prefetches[i].line == line) return 1;
    end
    return 0;
  endfunction

  // every probe names a pointer word of the root or a prefetched node, once
  function void check_probes(sea_walk_structure s, longint from_cycle = 0);
    bit seen[string];
    longint known[longint];
    known[s.root>>6] = 1;
    foreach (prefetches[i]) begin
      if (prefetches[i].stream == s.stream) known[prefetches[i].line] = 1;
    end
    foreach (probes[i]) begin
      string key;
      bit offset_ok = 0;
      if (probes[i].stream != s.stream || probes[i].cycle < from_cycle) continue;
      key = $sformatf("%0h.%0d", probes[i].line, probes[i].word);
      foreach (s.offsets[k]) offset_ok |= (probes[i].word == s.offsets[k] / 8);
      checks++;
      if (!known.exists(probes[i].line) || !offset_ok) begin
        error($sformatf(
              "stream %0d probe of line %0h word %0d is no pointer word of the walk",
              s.stream,
              probes[i].line,
              probes[i].word
              ));
      end
      if (seen.exists(key)) error($sformatf("stream %0d probed %s twice", s.stream, key));
      seen[key] = 1;
    end
  endfunction

  // prefetches are nodes of the walk, once each, level by level
  function void check_prefetches(sea_walk_structure s, bit complete, longint from_cycle = 0);
    int unsigned last_level = 0;
    bit seen[longint];
    int unsigned count = 0;
    foreach (prefetches[i]) begin
      longint node;
      if (prefetches[i].stream != s.stream || prefetches[i].cycle < from_cycle) continue;
      count++;
      checks++;
      node = -1;
      foreach (s.level[n]) if ((n >> 6) == prefetches[i].line && n != s.root) node = n;
      if (node < 0) begin
        error($sformatf(
              "stream %0d prefetched line %0h, no node of the walk", s.stream, prefetches[i].line));
        continue;
      end
      if (seen.exists(node)) error($sformatf("stream %0d prefetched %0h twice", s.stream, node));
      seen[node] = 1;
      if (s.level[node] < last_level) begin
        error($sformatf(
              "stream %0d prefetched level %0d after level %0d", s.stream, s.level[node], last_level
              ));
      end
      last_level = s.level[node];
    end
    if (complete) begin
      check(count == s.order.size(), $sformatf(
            "stream %0d: %0d prefetches, %0d nodes expected", s.stream, count, s.order.size()));
    end
  endfunction

  `include "sea_pf_walker_tests.svh"

endclass
