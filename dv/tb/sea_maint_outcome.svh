// one invalidated line: the host's value when the command started and when it was done
class sea_maint_drop;
  logic [LINE_ADDR_W-1:0] line;
  logic [LINE_W-1:0] start_value;
  logic [LINE_W-1:0] last_value;
  sea_mem_op at_start;
  sea_mem_op at_done;
  sea_mem_op between[$];
  logic [LINE_W-1:0] between_values[$];
endclass

// maintenance outcomes in the reference model
class sea_maint_outcome;
  sea_ref_model model;
  sea_host_env host;
  // set in the D build: device memory lines keep their memory value there, in either bias
  sea_home_device device;
  sea_devmem_model devmem;
  longint unsigned lines_dropped;
  bit tracking;
  sea_maint_drop tracked[$];
  longint tracked_start;

  function new(sea_ref_model model, sea_host_env host);
    this.model = model;
    this.host  = host;
  endfunction

  function bit device_line(logic [LINE_ADDR_W-1:0] line);
    return device != null && devmem != null && device.owns(line);
  endfunction

  function devmem_line_t memory_line(logic [LINE_ADDR_W-1:0] line);
    return devmem_line_t'(device.offset_of(line) >> 6);
  endfunction

  // what the other side holds now: the peer's modified copy, else memory. a dirty victim of a
  // device memory line goes to device memory in either bias, and the home serves a host-bias
  // line from there too
  function logic [LINE_W-1:0] host_value(logic [LINE_ADDR_W-1:0] line);
    if (host.peer.state_of(line) == MESI_M && host.peer.data.exists(line)) begin
      return host.peer.data[line];
    end
    if (device_line(line)) begin
      return devmem.read_line(memory_line(line));
    end
    return host.home.read_memory(line);
  endfunction

  function bit memory_poisoned(logic [LINE_ADDR_W-1:0] line);
    if (device_line(line)) begin
      return devmem.line_poisoned(memory_line(line));
    end
    return host.home.read_poison(line);
  endfunction

  // the drop happens at an unknown instant of the command, so the host's value is taken at its
  // start and at its end and a load may return either. a drop is optional where the testbench
  // cannot tell whether the line was hit, and a kept line then reads as before
  function sea_mem_op add_drop(logic [LINE_ADDR_W-1:0] line, logic [LINE_W-1:0] data, bit known,
                               bit optional, longint start);
    sea_mem_op op;
    op = new(PORT_PEER, line, start);
    op.accept_cycle = start;
    op.is_write = 1'b1;
    op.optional = optional;
    op.value_known = known;
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      model.add_write({line, 6'(i)}, known ? data[i*8+:8] : 8'h00, op);
    end
    return op;
  endfunction

  function void begin_invalidate(logic [LINE_ADDR_W-1:0] lines[$], bit optional, longint start,
                                 ref sea_maint_drop drops[$]);
    drops.delete();
    foreach (lines[i]) begin
      sea_maint_drop drop;
      if (!model.line_known.exists(lines[i]) || memory_poisoned(lines[i])) begin
        continue;
      end
      drop = new();
      drop.line = lines[i];
      drop.start_value = host_value(lines[i]);
      drop.last_value = drop.start_value;
      drop.at_start = add_drop(lines[i], drop.start_value, 1'b1, optional, start);
      drop.at_done = add_drop(lines[i], '0, 1'b0, optional, start);
      drops.push_back(drop);
    end
    tracked = drops;
    tracked_start = start;
    tracking = 1'b1;
  endfunction

  // a writeback or a peer store in the command's time changes the value a drop reverts to, so
  // every value the host side takes meanwhile is a candidate too
  task track();
    forever begin
      @(posedge host.vif.clk);
      if (!tracking) begin
        continue;
      end
      foreach (tracked[i]) begin
        logic [LINE_W-1:0] value;
        value = host_value(tracked[i].line);
        if (value != tracked[i].last_value) begin
          tracked[i].last_value = value;
          tracked[i].between.push_back(
              add_drop(tracked[i].line, value, 1'b1, tracked[i].at_start.optional, tracked_start));
          tracked[i].between_values.push_back(value);
        end
      end
    end
  endtask

  function void set_value(sea_mem_op op, logic [LINE_W-1:0] data);
    foreach (op.addrs[n]) begin
      foreach (model.history[op.addrs[n]].writes[i]) begin
        if (model.history[op.addrs[n]].writes[i].op == op) begin
          model.history[op.addrs[n]].writes[i].value = data[(op.addrs[n]%LINE_BYTES)*8+:8];
        end
      end
    end
    op.value_known = 1'b1;
  endfunction

  // each dropped value is a write of every word, for the atomicity count
  function void count_words(logic [LINE_ADDR_W-1:0] line, logic [LINE_W-1:0] data);
    for (int unsigned w = 0; w < LINE_BYTES; w += 4) begin
      model.word_writes[model.word_key({line, 6'(w)}, 1'b0)][longint'(data[w*8+:32])]++;
      if (w % 8 == 0) begin
        model.word_writes[model.word_key({line, 6'(w)}, 1'b1)][longint'(data[w*8+:64])]++;
      end
    end
  endfunction

  function void end_invalidate(ref sea_maint_drop drops[$], input longint done);
    tracking = 1'b0;
    tracked.delete();
    foreach (drops[i]) begin
      logic [LINE_W-1:0] data;
      foreach (drops[i].between[k]) begin
        drops[i].between[k].pending = 1'b0;
        drops[i].between[k].complete_cycle = done;
        count_words(drops[i].line, drops[i].between_values[k]);
      end
      data = host_value(drops[i].line);
      set_value(drops[i].at_done, data);
      count_words(drops[i].line, data);
      count_words(drops[i].line, drops[i].start_value);
      drops[i].at_start.pending = 1'b0;
      drops[i].at_start.complete_cycle = done;
      drops[i].at_done.pending = 1'b0;
      drops[i].at_done.complete_cycle = done;
      lines_dropped++;
    end
    model.retry_deferred(1'b0);
  endfunction
endclass
