// transaction-level walker model: one walk at a time, breadth first, against a word memory
class sea_walker_ref;
  logic        [63:0] memory[longint];
  bit                 dropped_line[longint];
  longint             host_base;
  longint             host_limit;

  // expected outputs, as text keys so they compare as multisets
  string              probes                [$];
  string              prefetches            [$];
  int unsigned        dropped;

  // the walk in progress
  int unsigned        stream;
  longint             offsets               [$];
  int unsigned        depth;
  int                 last_used;
  longint             frontier              [$];
  int                 frontier_level        [$];
  int                 line_level[longint];

  function logic [63:0] word_at(longint address);
    longint index = address >> 3;
    return memory.exists(index) ? memory[index] : 64'd0;
  endfunction

  function void write_word(longint address, logic [63:0] value);
    memory[address>>3] = value;
  endfunction

  function bit in_map(logic [63:0] pointer);
    longint page;
    if (pointer[63:48] != 0) return 1'b0;
    page = longint'(pointer[47:12]);
    return page >= host_base && page < host_limit;
  endfunction

  static function string probe_key(longint line, int unsigned word, int unsigned stream);
    return $sformatf("probe line %0h word %0d stream %0d", line, word, stream);
  endfunction

  static function string prefetch_key(longint line, int unsigned stream);
    return $sformatf("prefetch line %0h stream %0d", line, stream);
  endfunction

  function void start(longint base, longint offsets[$], int unsigned depth, int unsigned stream);
    this.stream = stream;
    this.offsets = offsets;
    this.depth = depth;
    last_used = 0;
    frontier.delete();
    frontier_level.delete();
    line_level.delete();
    frontier.push_back(base & ~longint'(7));
    frontier_level.push_back(0);
    line_level[base>>6] = 0;
    advance();
  endfunction

  // a use of the root or a child raises the last used level
  function void use_line(longint line);
    if (line_level.exists(line) && line_level[line] > last_used) last_used = line_level[line];
    advance();
  endfunction

  // walk every frontier node below the depth limit
  function void advance();
    int index = 0;
    while (index < frontier.size()) begin
      longint node = frontier[index];
      int level = frontier_level[index];
      if (level >= last_used + int'(depth)) begin
        index++;
        continue;
      end
      frontier.delete(index);
      frontier_level.delete(index);
      foreach (offsets[i]) begin
        longint address = node + offsets[i];
        logic [63:0] pointer;
        probes.push_back(probe_key(address >> 6, int'((address >> 3) & 7), stream));
        if (dropped_line.exists(address >> 6)) continue;
        pointer = word_at(address);
        if (pointer == 0) continue;
        if (!in_map(pointer)) begin
          dropped++;
          continue;
        end
        prefetches.push_back(prefetch_key(longint'(pointer) >> 6, stream));
        frontier.push_back(longint'(pointer) & ~longint'(7));
        frontier_level.push_back(level + 1);
        line_level[longint'(pointer)>>6] = level + 1;
      end
      index = 0;
    end
  endfunction
endclass
