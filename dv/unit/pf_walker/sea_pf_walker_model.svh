// memory behind the banks and the breadth-first walk the specification asks for
class sea_walk_memory;
  bit             [63:0] word[longint];
  answer_status_e        status_of_line[longint];
  window_t               host_window;
  window_t               dev_window;

  function bit [63:0] read(longint address);
    return word.exists(address) ? word[address] : 64'd0;
  endfunction

  function answer_status_e status(longint line);
    return status_of_line.exists(line) ? status_of_line[line] : ANSWER_OK;
  endfunction

  function bit mapped(bit [63:0] pointer);
    longint page = pointer[47:12];
    bit in_host = page >= host_window.base && page < host_window.limit;
    bit in_dev = page >= dev_window.base && page < dev_window.limit &&
        page - dev_window.base < (64'd1 << 24);
    return pointer[63:48] == 0 && (in_host || in_dev);
  endfunction
endclass

class sea_walk_structure;
  int unsigned stream;
  longint      root;
  int unsigned offsets        [$];
  int unsigned depth;
  // expected walk with no uses: nodes and levels, drops
  int unsigned level[longint];
  longint      order          [$];
  int unsigned unmapped;

  function bit [HINT_W-1:0] descriptor();
    bit [HINT_W-1:0] value = '0;
    value[47:0] = root[47:0];
    foreach (offsets[i]) value[64+16*i+:16] = offsets[i];
    value[128+:3] = offsets.size();
    value[136+:4] = depth;
    return value;
  endfunction

  // breadth first; a node below the depth limit is expanded
  function void expect_walk(sea_walk_memory memory, int unsigned limit);
    longint queue[$];
    level.delete();
    order.delete();
    unmapped = 0;
    queue.push_back(root);
    level[root] = 0;
    while (queue.size() > 0) begin
      longint node = queue.pop_front();
      if (level[node] >= limit) continue;
      if (memory.status(node >> 6) != ANSWER_OK) continue;
      foreach (offsets[i]) begin
        bit [63:0] pointer = memory.read(node + offsets[i]);
        if (pointer == 0) continue;
        if (!memory.mapped(pointer)) begin
          unmapped++;
          continue;
        end
        level[pointer] = level[node] + 1;
        order.push_back(pointer);
        queue.push_back(pointer);
      end
    end
  endfunction
endclass
