// stride engines as the specification describes them, one event at a time
class sea_stride_model_engine;
  engine_state_e state;
  int unsigned   stream;
  longint        stride;
  longint        last;
  longint        predicted;
  int unsigned   birth;
  int unsigned   death;
  int unsigned   length;
  // furthest line the window has reached since the stream last restarted
  longint        coverage;
  longint        interval_x8;
  bit            interval_valid;
  longint        last_cycle;
  int unsigned   reach;
endclass

class sea_stride_model;
  localparam longint LINE_MASK = (64'd1 << LINE_ADDR_W) - 1;
  localparam int unsigned TS_MASK = (1 << TIMESTAMP_W) - 1;

  int unsigned            engines;
  sea_stride_model_engine engine          [];
  int unsigned            timestamp;
  int unsigned            affinity;
  int unsigned            distance_max;
  longint                 latency_x8;
  bit                     latency_valid;
  int unsigned            taken_by_kind   [4];
  int unsigned            walker_uses;

  function new(int unsigned engines);
    this.engines = engines;
    engine = new[engines];
    reset();
  endfunction

  function void reset();
    foreach (engine[e]) begin
      engine[e] = new();
      engine[e].state = ENGINE_OFF;
    end
    timestamp = 0;
    affinity = 200;
    distance_max = 16;
    latency_x8 = 0;
    latency_valid = 0;
    walker_uses = 0;
    foreach (taken_by_kind[k]) taken_by_kind[k] = 0;
  endfunction

  function int find(int unsigned stream);
    foreach (engine[e]) begin
      if (engine[e].state != ENGINE_OFF && engine[e].stream == stream) return e;
    end
    return -1;
  endfunction

  // log2 in eighths: leading-one position, then the three bits below it
  static function int unsigned log_code(int unsigned value);
    int unsigned position = 0;
    int unsigned fraction;
    for (int i = 0; i < 32; i++) if (value >> i != 0) position = i;
    if (position >= 3) fraction = (value >> (position - 3)) & 7;
    else fraction = (value << (3 - position)) & 7;
    return position * 8 + fraction;
  endfunction

  function int unsigned density(int e);
    int unsigned age = (engine[e].death - engine[e].birth + 1) & TS_MASK;
    int gap = int'(log_code(age)) - int'(log_code(engine[e].length));
    if (gap < 0) return 255;
    if (gap > 255) return 0;
    return 255 - gap;
  endfunction

  // lowest density among allocated engines, lowest number on a tie
  function int lowest();
    int best = -1;
    foreach (engine[e]) begin
      if (engine[e].state == ENGINE_OFF) continue;
      if (best < 0 || density(e) < density(best)) best = e;
    end
    return best;
  endfunction

  static function int unsigned cap(engine_state_e state);
    case (state)
      ENGINE_LC1, ENGINE_HC1: return 1;
      ENGINE_HC2: return 2;
      ENGINE_HC4: return 4;
      ENGINE_HC6: return 6;
      default: return 0;
    endcase
  endfunction

  static function bit active(engine_state_e state);
    return state inside {ENGINE_LC1, ENGINE_HC1, ENGINE_HC2, ENGINE_HC4, ENGINE_HC6};
  endfunction

  // the transition table of the specification
  static function engine_state_e transition(engine_state_e state, string event_name, bit affine);
    case (state)
      ENGINE_SD:
      case (event_name)
        "MP": return ENGINE_LC1;
        "PEM": return ENGINE_TC;
        default: return ENGINE_SD;
      endcase
      ENGINE_TC:
      case (event_name)
        "MP": return ENGINE_LC1;
        "MU": return ENGINE_SD;
        "PEM": return ENGINE_OFF;
        default: return ENGINE_TC;
      endcase
      ENGINE_AFD:
      case (event_name)
        "MP", "MU": return affine ? ENGINE_HC1 : ENGINE_SD;
        "PU": return ENGINE_LC1;
        "PEM": return ENGINE_TC;
        default: return ENGINE_AFD;
      endcase
      default: begin
        engine_state_e up[engine_state_e] = '{
            ENGINE_LC1: ENGINE_HC1,
            ENGINE_HC1: ENGINE_HC2,
            ENGINE_HC2: ENGINE_HC4,
            ENGINE_HC4: ENGINE_HC6,
            ENGINE_HC6: ENGINE_HC6
        };
        engine_state_e down[engine_state_e] = '{
            ENGINE_LC1: ENGINE_AFD,
            ENGINE_HC1: ENGINE_LC1,
            ENGINE_HC2: ENGINE_HC1,
            ENGINE_HC4: ENGINE_HC2,
            ENGINE_HC6: ENGINE_HC4
        };
        if (event_name == "PU") return up[state];
        if (event_name inside {"PV", "MU", "PEM"}) return down[state];
        return state;
      end
    endcase
  endfunction

  function void latency_sample(int unsigned cycles);
    if (!latency_valid) latency_x8 = longint'(cycles) * 8;
    else latency_x8 = latency_x8 + cycles - (latency_x8 >> 3);
    latency_valid = 1;
  endfunction

  // smallest d from 1 to 6 with d times the interval at least the latency
  function int unsigned distance(int e);
    longint interval = engine[e].interval_x8 >> 3;
    int unsigned d = 6;
    if (!engine[e].interval_valid) d = 1;
    else begin
      for (int k = 6; k >= 1; k--) if (k * interval >= (latency_x8 >> 3)) d = k;
    end
    return (d > distance_max) ? distance_max : d;
  endfunction

  static function longint wrap(longint line);
    return line & LINE_MASK;
  endfunction

  function void start_stream(int e, longint line, longint cycle);
    engine[e].birth = timestamp;
    engine[e].death = timestamp;
    engine[e].length = 1;
    engine[e].last = line;
    engine[e].last_cycle = cycle;
  endfunction

  function void stream_access(int e, longint line, longint cycle);
    longint sample = (cycle - engine[e].last_cycle) & 16'hffff;
    engine[e].last = line;
    engine[e].predicted = wrap(line + engine[e].stride);
    engine[e].death = timestamp;
    if (engine[e].length < 16'hffff) engine[e].length++;
    if (!engine[e].interval_valid) engine[e].interval_x8 = sample * 8;
    else engine[e].interval_x8 = engine[e].interval_x8 + sample - (engine[e].interval_x8 >> 3);
    engine[e].interval_valid = 1;
    engine[e].last_cycle = cycle;
  endfunction

  function void restart_window(int e, longint line);
    engine[e].coverage = line;
  endfunction

  function void update_window(int e);
    longint reach_line;
    int unsigned n = (engine[e].reach < cap(engine[e].state)) ? engine[e].reach :
        cap(engine[e].state);
    if (!active(engine[e].state)) return;
    reach_line = engine[e].last + longint'(n) * engine[e].stride;
    if ((engine[e].stride > 0 && reach_line > engine[e].coverage) ||
        (engine[e].stride < 0 && reach_line < engine[e].coverage)) begin
      engine[e].coverage = reach_line;
    end
  endfunction

  // one training event as the unit takes it; cycle is when the state stage sees it
  function void take(train_kind_e kind, pf_src_e source, int unsigned stream, longint line,
                     longint cycle);
    int e;
    string name;
    bit affine;
    engine_state_e prior;
    timestamp = (timestamp + 1) & TS_MASK;
    taken_by_kind[kind]++;
    if (kind != TRAIN_MISS && source == PF_SRC_WALKER) begin
      if (kind inside {TRAIN_USE, TRAIN_MERGE}) walker_uses++;
      return;
    end
    e = find(stream);
    if (e < 0) begin
      if (kind != TRAIN_MISS) return;
      foreach (engine[f]) begin
        if (engine[f].state == ENGINE_OFF) begin
          engine[f].state = ENGINE_SD;
          engine[f].stream = stream;
          engine[f].stride = 1;
          engine[f].predicted = wrap(line + 1);
          engine[f].interval_valid = 0;
          engine[f].interval_x8 = 0;
          start_stream(f, line, cycle);
          engine[f].reach = distance(f);
          return;
        end
      end
      e = lowest();
      if (e < 0) return;
      engine[e].state = transition(engine[e].state, "PEM", 0);
      engine[e].reach = distance(e);
      return;
    end

    case (kind)
      TRAIN_MISS: name = (line == engine[e].predicted) ? "MP" : "MU";
      TRAIN_UNUSED: name = "PV";
      default: name = "PU";
    endcase
    affine = ((timestamp - engine[e].death) & TS_MASK) <= affinity;
    prior = engine[e].state;
    engine[e].state = transition(prior, name, affine);

    case (prior)
      ENGINE_SD, ENGINE_TC: begin
        if (name == "MP") begin
          stream_access(e, line, cycle);
          restart_window(e, line);
        end else if (name == "MU") begin
          longint difference = wrap(line - engine[e].last);
          longint signed_difference = (difference >= (64'd1 << (LINE_ADDR_W - 1))) ?
              difference - (64'd1 << LINE_ADDR_W) : difference;
          engine[e].death = timestamp;
          engine[e].last = line;
          if (signed_difference != 0 && signed_difference >= -32768 &&
              signed_difference < 32768) begin
            engine[e].stride = signed_difference;
          end
          engine[e].predicted = wrap(line + engine[e].stride);
        end
      end
      ENGINE_AFD: begin
        if (name inside {"MP", "MU"}) begin
          if (!affine) begin
            engine[e].stride = 1;
            engine[e].interval_valid = 0;
            engine[e].interval_x8 = 0;
          end
          start_stream(e, line, cycle);
          engine[e].predicted = wrap(line + engine[e].stride);
          if (affine) restart_window(e, line);
        end else if (name == "PU") begin
          stream_access(e, line, cycle);
          restart_window(e, line);
        end
      end
      default: begin
        if (name == "MP") begin
          stream_access(e, line, cycle);
          restart_window(e, line);
        end else if (name == "PU") begin
          stream_access(e, line, cycle);
        end
      end
    endcase
    engine[e].reach = distance(e);
    update_window(e);
  endfunction

endclass
