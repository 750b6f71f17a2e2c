typedef enum int {
  PEER_LOAD,
  PEER_STORE,
  PEER_ATOMIC
} peer_op_e;

typedef struct {
  peer_op_e kind;
  line_data_t data;
  bit [63:0] mask;
  longint unsigned started;
} peer_op_t;

// second caching agent standing in for the host cores
class sea_peer_agent;

  // knobs
  bit              enabled                        = 1'b1;
  int unsigned     issue_percent                  = 10;
  int unsigned     load_weight                    = 50;
  int unsigned     store_weight                   = 40;
  int unsigned     atomic_weight                  = 10;
  int unsigned     evict_percent                  = 2;
  int unsigned     max_outstanding                = 4;
  int unsigned     partial_store_percent          = 50;

  // environment
  string           name                           = "peer";
  sea_home_model   home;
  sea_mem_observer observer;
  sea_host_random  random;
  line_t           pool                 [     $];

  // cache
  mesi_e           state                [line_t];
  line_data_t      data                 [line_t];
  bit              poison               [line_t];
  peer_op_t        waiting              [line_t];

  // statistics
  int unsigned     loads;
  int unsigned     stores;
  int unsigned     atomics;
  int unsigned     poisoned_loads;
  int unsigned     evictions;
  int unsigned     recalls;
  int unsigned     race_stores;
  longint unsigned wait_max;

  function new(sea_home_model home, longint unsigned seed, sea_mem_observer observer = null);
    this.home = home;
    this.observer = observer;
    random = new(seed ^ 64'h7065_6572);
    home.peer = this;
  endfunction

  function void set_pool(line_t lines[$]);
    pool = lines;
  endfunction

  function mesi_e state_of(line_t line);
    return state.exists(line) ? state[line] : MESI_I;
  endfunction

  function int unsigned outstanding();
    return waiting.size();
  endfunction

  // one cycle: maybe start an operation, maybe evict a line
  function void step();
    line_t line;
    if (pool.size() == 0) begin
      return;
    end
    if (enabled && waiting.size() < max_outstanding && random.percent(issue_percent)) begin
      line = pool[random.below(pool.size())];
      if (!waiting.exists(line)) begin
        start(line, pick_kind());
      end
    end
    if (random.percent(evict_percent)) begin
      line = pool[random.below(pool.size())];
      if (!waiting.exists(line) && state_of(line) != MESI_I) begin
        evict(line);
      end
    end
  endfunction

  local function peer_op_e pick_kind();
    int unsigned pick;
    pick = random.below(load_weight + store_weight + atomic_weight);
    if (pick < load_weight) begin
      return PEER_LOAD;
    end
    if (pick < load_weight + store_weight) begin
      return PEER_STORE;
    end
    return PEER_ATOMIC;
  endfunction

  function void start(line_t line, peer_op_e kind);
    peer_op_t op;
    bit exclusive;
    if (waiting.exists(line)) begin
      sea_tb_report::error(name, $sformatf("operation on line 0x%0h while another one waits", line
                           ));
      return;
    end
    op.kind = kind;
    op.started = home.cycle;
    op.data = random.line_data();
    if (kind == PEER_STORE && random.percent(partial_store_percent)) begin
      op.mask = random.next();
      if (op.mask == 0) begin
        op.mask = 64'h1;
      end
    end else begin
      op.mask = '1;
    end
    exclusive = kind != PEER_LOAD;
    waiting[line] = op;
    if (exclusive ? state_of(line) == MESI_M : state_of(line) != MESI_I) begin
      perform(line);
    end else begin
      home.peer_acquire(line, exclusive, 1'b0);
    end
  endfunction

  // a store timed to race the home's grant of this line
  function void race_store(line_t line);
    peer_op_t op;
    if (waiting.exists(line)) begin
      return;
    end
    race_stores++;
    op.kind = PEER_STORE;
    op.started = home.cycle;
    op.data = random.line_data();
    op.mask = random.next() | 64'h1;
    waiting[line] = op;
    home.peer_acquire(line, 1'b1, 1'b1);
  endfunction

  // the home granted the line
  function void acquired(line_t line, bit exclusive);
    if (!waiting.exists(line)) begin
      sea_tb_report::error(name, $sformatf(
                           "home granted line 0x%0h that the peer did not ask for", line));
      return;
    end
    if (state_of(line) == MESI_I) begin
      data[line]   = home.read_memory(line);
      poison[line] = home.read_poison(line);
    end
    if (exclusive) begin
      state[line] = MESI_M;
    end else if (state_of(line) == MESI_I) begin
      state[line] = MESI_S;
    end
    perform(line);
  endfunction

  local function void perform(line_t line);
    peer_op_t op;
    line_data_t old_data;
    bit [63:0] mask;
    longint unsigned value;
    int unsigned offset;
    op = waiting[line];
    waiting.delete(line);
    if (home.cycle - op.started > wait_max) begin
      wait_max = home.cycle - op.started;
    end
    case (op.kind)
      PEER_LOAD: begin
        loads++;
        report_load(line);
      end
      PEER_STORE: begin
        stores++;
        data[line] = merge_line(data[line], op.data, op.mask);
        if (op.mask == '1) begin
          poison[line] = 1'b0;
        end
        if (observer != null) begin
          observer.host_store(home.cycle, line, data[line], op.mask);
        end
      end
      default: begin
        atomics++;
        report_load(line);
        old_data = data[line];
        offset = random.below(8);
        value = old_data[offset*64+:64] + op.data[63:0];
        data[line][offset*64+:64] = value;
        mask = 64'hff << (offset * 8);
        if (observer != null) begin
          observer.host_store(home.cycle, line, data[line], mask);
        end
      end
    endcase
  endfunction

  local function void report_load(line_t line);
    if (poison[line]) begin
      poisoned_loads++;
    end else if (observer != null) begin
      observer.host_load(home.cycle, line, data[line]);
    end
  endfunction

  local function void evict(line_t line);
    evictions++;
    if (state[line] == MESI_M) begin
      home.write_memory(line, data[line], poison[line]);
    end
    state[line] = MESI_I;
  endfunction

  // the home takes the line for the device: write back, then keep a shared copy or none
  function void recall(line_t line, bit invalidate);
    if (state_of(line) == MESI_I) begin
      return;
    end
    if (waiting.exists(line)) begin
      sea_tb_report::error(name, $sformatf(
                           "home recalls line 0x%0h while the peer waits for it", line));
    end
    recalls++;
    if (state[line] == MESI_M) begin
      home.write_memory(line, data[line], poison[line]);
      state[line] = MESI_S;
    end
    if (invalidate) begin
      state[line] = MESI_I;
    end
  endfunction

  function string statistics();
    return $sformatf(
        {
          "loads %0d (%0d poisoned, not checked), stores %0d, atomics %0d, ",
          "race stores %0d, evictions %0d, recalls %0d, longest wait %0d cycles"
        },
        loads,
        poisoned_loads,
        stores,
        atomics,
        race_stores,
        evictions,
        recalls,
        wait_max
    );
  endfunction

endclass
