// transaction-level stride engine model, one training event at a time
class sea_stride_ref_engine;
  engine_state_e state;
  int unsigned   stream;
  longint        stride;
  longint        last;
  longint        birth;
  longint        death;
  longint        length;
  int unsigned   density;

  // access interval, eight times the average
  bit            interval_valid;
  longint        interval;
  bit            access_valid;
  longint        access_cycle;

  // prefetch window
  longint        next_line;
  int            ahead;

  function new();
    state = ENGINE_OFF;
  endfunction
endclass

class sea_stride_ref;
  int unsigned          engines;
  sea_stride_ref_engine engine                [];
  longint               now;
  bit                   enabled;
  int unsigned          distance_max;
  int unsigned          affinity;

  // miss latency, eight times the average
  bit                   latency_valid;
  longint               latency;

  // expected outputs
  longint               expected[int unsigned]     [$];
  longint               expected_uses         [$ ];
  int unsigned          expected_streams      [$ ];
  longint               count_sum[string];

  // last events per stream, for failure reports
  string                history[int unsigned]      [$];
  int unsigned          seen_case[string];

  function new(int unsigned engines);
    this.engines = engines;
    engine = new[engines];
    reset();
  endfunction

  function void reset();
    foreach (engine[e]) engine[e] = new();
    now = 0;
    enabled = 1'b1;
    distance_max = 16;
    affinity = 200;
    latency_valid = 1'b0;
    latency = 0;
    expected.delete();
    expected_uses.delete();
    expected_streams.delete();
    count_sum.delete();
    history.delete();
    seen_case.delete();
  endfunction

  static function int unsigned log_code(longint value);
    int p;
    longint scaled;
    if (value <= 0) return 0;
    p = 0;
    while ((value >> (p + 1)) != 0) p++;
    scaled = (p >= 3) ? (value >> (p - 3)) : (value << (3 - p));
    return 8 * p + int'(scaled & 7);
  endfunction

  static function int unsigned cap_of(engine_state_e state);
    case (state)
      ENGINE_LC1, ENGINE_HC1: return 1;
      ENGINE_HC2: return 2;
      ENGINE_HC4: return 4;
      ENGINE_HC6: return 6;
      default: return 0;
    endcase
  endfunction

  static function bit active(engine_state_e state);
    return cap_of(state) != 0;
  endfunction

  static function engine_state_e higher(engine_state_e state);
    case (state)
      ENGINE_LC1: return ENGINE_HC1;
      ENGINE_HC1: return ENGINE_HC2;
      ENGINE_HC2: return ENGINE_HC4;
      default: return ENGINE_HC6;
    endcase
  endfunction

  static function engine_state_e lower(engine_state_e state);
    case (state)
      ENGINE_HC6: return ENGINE_HC4;
      ENGINE_HC4: return ENGINE_HC2;
      ENGINE_HC2: return ENGINE_HC1;
      ENGINE_HC1: return ENGINE_LC1;
      default: return ENGINE_AFD;
    endcase
  endfunction

  function int find(int unsigned stream);
    foreach (engine[e]) begin
      if (engine[e].state != ENGINE_OFF && engine[e].stream == stream) return e;
    end
    return -1;
  endfunction

  function int lowest_free();
    foreach (engine[e]) if (engine[e].state == ENGINE_OFF) return e;
    return -1;
  endfunction

  // ties go to the lower engine
  function int lowest_density();
    int best = -1;
    foreach (engine[e]) begin
      if (engine[e].state == ENGINE_OFF) continue;
      if (best < 0 || engine[e].density < engine[best].density) best = e;
    end
    return best;
  endfunction

  function void update_density(int e);
    longint age = engine[e].death - engine[e].birth + 1;
    int value = 255 + int'(log_code(engine[e].length)) - int'(log_code(age));
    engine[e].density = (value < 0) ? 0 : (value > 255) ? 255 : value;
  endfunction

  function void interval_sample(int e, longint cycle);
    if (engine[e].access_valid) begin
      longint sample = cycle - engine[e].access_cycle;
      if (!engine[e].interval_valid) engine[e].interval = sample << 3;
      else engine[e].interval += sample - (engine[e].interval >> 3);
      engine[e].interval_valid = 1'b1;
    end
    engine[e].access_valid = 1'b1;
    engine[e].access_cycle = cycle;
  endfunction

  function void latency_sample(longint cycles);
    if (!latency_valid) latency = cycles << 3;
    else latency += cycles - (latency >> 3);
    latency_valid = 1'b1;
  endfunction

  function longint latency_cycles();
    return latency >> 3;
  endfunction

  // smallest d of 1 to 6 with d times the interval at least the latency
  function int unsigned distance(int e);
    int unsigned d = 6;
    if (!engine[e].interval_valid) d = 1;
    else begin
      for (int unsigned k = 1; k <= 6; k++) begin
        if (k * engine[e].interval >= latency) begin
          d = k;
          break;
        end
      end
    end
    if (d > distance_max) d = distance_max;
    if (d > cap_of(engine[e].state)) d = cap_of(engine[e].state);
    return d;
  endfunction

  function void restart_window(int e, longint line);
    engine[e].next_line = line + engine[e].stride;
    engine[e].ahead = 0;
  endfunction

  function void allocate(int e, int unsigned stream, longint line, longint cycle);
    engine[e].state = ENGINE_SD;
    engine[e].stream = stream;
    engine[e].stride = 1;
    engine[e].birth = now;
    engine[e].death = now;
    engine[e].length = 1;
    engine[e].interval_valid = 1'b0;
    engine[e].access_valid = 1'b1;
    engine[e].access_cycle = cycle;
    engine[e].last = line;
    engine[e].ahead = 0;
    update_density(e);
  endfunction

  function void note(int unsigned stream, string text);
    history[stream].push_back(text);
    if (history[stream].size() > 12) void'(history[stream].pop_front());
  endfunction

  // an event as the unit takes it; cycle is the cycle the testbench presents it
  function void take(train_kind_e kind, pf_src_e source, int unsigned stream, longint line,
                     longint cycle);
    int e;
    string what;
    case (kind)
      TRAIN_MISS: count_sum["miss"]++;
      TRAIN_MERGE: count_sum["late"]++;
      TRAIN_USE: count_sum["used"]++;
      default: count_sum["unused"]++;
    endcase
    if (!enabled) return;
    now++;
    if (source == PF_SRC_WALKER && kind != TRAIN_MISS) begin
      if (kind != TRAIN_UNUSED) begin
        expected_uses.push_back(line);
        expected_streams.push_back(stream);
      end
      return;
    end
    e = find(stream);
    if (e < 0) begin
      if (kind != TRAIN_MISS) begin
        note(stream, $sformatf("t%0d %s %0h: no engine, discarded", now, kind.name(), line));
        return;
      end
      e = lowest_free();
      if (e >= 0) begin
        allocate(e, stream, line, cycle);
        note(stream, $sformatf("t%0d MISS %0h: allocates engine %0d", now, line, e));
        return;
      end
      e = lowest_density();
      note(stream, $sformatf(
           "t%0d MISS %0h: PEM to engine %0d (stream %0d, %s, density %0d)",
           now,
           line,
           e,
           engine[e].stream,
           engine[e].state.name(),
           engine[e].density
           ));
      pem(e);
      return;
    end
    what = $sformatf(
        "t%0d %s %0h in %s (last %0h stride %0d)",
        now,
        kind.name(),
        line,
        engine[e].state.name(),
        engine[e].last,
        engine[e].stride
    );
    case (kind)
      TRAIN_MISS: miss(e, line, cycle);
      TRAIN_MERGE, TRAIN_USE: used(e, line, cycle);
      default: unused(e);
    endcase
    note(stream, {what, $sformatf(" -> %s", engine[e].state.name())});
    if (engine[e].state != ENGINE_OFF) update_density(e);
  endfunction

  function void pem(int e);
    seen_case[$sformatf("PEM in %s", engine[e].state.name())]++;
    case (engine[e].state)
      ENGINE_SD: engine[e].state = ENGINE_TC;
      ENGINE_TC: engine[e].state = ENGINE_OFF;
      ENGINE_AFD: engine[e].state = ENGINE_TC;
      default: engine[e].state = lower(engine[e].state);
    endcase
    note(engine[e].stream, $sformatf("t%0d PEM -> %s", now, engine[e].state.name()));
  endfunction

  function void miss(int e, longint line, longint cycle);
    bit predicted = (line == engine[e].last + engine[e].stride);
    seen_case[$sformatf("%s in %s", predicted?"MP" : "MU", engine[e].state.name())]++;
    case (engine[e].state)
      ENGINE_SD, ENGINE_TC: begin
        if (predicted) begin
          engine[e].state = ENGINE_LC1;
          advance(e, line, cycle);
          restart_window(e, line);
        end else begin
          longint difference = line - engine[e].last;
          engine[e].state = ENGINE_SD;
          engine[e].death = now;
          if (difference != 0 && difference < (1 << 15) && difference > -(1 << 15)) begin
            engine[e].stride = difference;
          end
          engine[e].last = line;
        end
      end
      ENGINE_AFD: begin
        if (now - engine[e].death <= affinity) begin
          seen_case["affinity rebase"]++;
          engine[e].state  = ENGINE_HC1;
          engine[e].birth  = now;
          engine[e].death  = now;
          engine[e].length = 1;
          engine[e].last   = line;
          restart_window(e, line);
        end else begin
          allocate(e, engine[e].stream, line, cycle);
        end
      end
      default: begin
        if (predicted) begin
          advance(e, line, cycle);
          restart_window(e, line);
        end else begin
          engine[e].state = lower(engine[e].state);
        end
      end
    endcase
  endfunction

  function void advance(int e, longint line, longint cycle);
    engine[e].length++;
    engine[e].death = now;
    engine[e].last  = line;
    interval_sample(e, cycle);
  endfunction

  function void used(int e, longint line, longint cycle);
    seen_case[$sformatf("PU in %s", engine[e].state.name())]++;
    if (engine[e].state == ENGINE_AFD) begin
      engine[e].state = ENGINE_LC1;
      advance(e, line, cycle);
      restart_window(e, line);
    end else if (active(engine[e].state)) begin
      engine[e].state = higher(engine[e].state);
      advance(e, line, cycle);
      if (engine[e].ahead > 0) engine[e].ahead--;
    end
  endfunction

  function void unused(int e);
    seen_case[$sformatf("PV in %s", engine[e].state.name())]++;
    if (active(engine[e].state)) engine[e].state = lower(engine[e].state);
  endfunction

  // prefetches the engines issue once the event has settled
  function void issue();
    foreach (engine[e]) begin
      if (!enabled || !active(engine[e].state)) continue;
      while (engine[e].ahead < int'(distance(
          e
      ))) begin
        expected[engine[e].stream].push_back(engine[e].next_line);
        note(engine[e].stream, $sformatf("   prefetch %0h", engine[e].next_line));
        engine[e].next_line += engine[e].stride;
        engine[e].ahead++;
      end
    end
  endfunction

  function void disable_all();
    foreach (engine[e]) engine[e].state = ENGINE_OFF;
    enabled = 1'b0;
  endfunction

  function void dump_history(int unsigned stream);
    if (!history.exists(stream)) return;
    foreach (history[stream][i]) $display("  stream %0d: %s", stream, history[stream][i]);
  endfunction
endclass
