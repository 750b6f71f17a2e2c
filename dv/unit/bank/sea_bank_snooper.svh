typedef enum int {
  PENDING_AUTO,
  PENDING_FORCED
} pending_mode_e;

typedef struct {
  h2d_snp_op_e   op;
  line_addr_t    line;
  pending_mode_e mode;
  logic          grant_pending;
  link_tag_t     grant_tag;
} snoop_item_t;

typedef struct {
  h2d_snp_t    snp;
  longint      present_cycle;
  bit          accepted;
  bit          held;
  int unsigned stalls;
  bit          late;
} snoop_state_t;

typedef struct {
  h2d_snp_t     snp;
  bank_snprsp_t rsp;
  line_data_t   data;
  logic         poison;
  longint       cycle;
  longint       latency;
  bit           held;
} snoop_answer_t;

// a held snoop is timed from the arrival of its grant with both data beats, or of its
// Retry. cycles in which the testbench stalls the answer do not count
// an answer is complete with its header and, when it forwards data, both beats, which may
// come in either order relative to the header
class sea_bank_snooper;
  virtual sea_snp_if vif;
  virtual sea_ldata_if data_vif;
  bank_snprsp_t headers[int unsigned];
  line_data_t beat_data[int unsigned];
  logic [1:0] beat_seen[int unsigned];
  logic [1:0] beat_poison[int unsigned];
  sea_bank_home home;
  sea_bank_model model;
  longint now;
  int unsigned ready_percent;
  int unsigned bound;
  int unsigned mutate_percent;
  snoop_item_t queue[$];
  bit presenting;
  h2d_snp_t current;
  snoop_state_t outstanding[int unsigned];
  snoop_answer_t answers[$];
  bit last_stalled;
  bank_snprsp_t last_rsp;
  longint worst_latency;
  int unsigned mutations;

  function new(virtual sea_snp_if vif, sea_bank_home home, sea_bank_model model);
    this.vif = vif;
    this.home = home;
    this.model = model;
    ready_percent = 100;
    bound = SNOOP_BOUND_CYCLES;
    mutate_percent = 0;
  endfunction

  function void submit(h2d_snp_op_e op, line_addr_t line);
    snoop_item_t item;
    item.op = op;
    item.line = line;
    item.mode = PENDING_AUTO;
    item.grant_pending = 1'b0;
    item.grant_tag = '0;
    queue.push_back(item);
  endfunction

  function void submit_forced(h2d_snp_op_e op, line_addr_t line, logic grant_pending,
                              link_tag_t grant_tag);
    snoop_item_t item;
    item.op = op;
    item.line = line;
    item.mode = PENDING_FORCED;
    item.grant_pending = grant_pending;
    item.grant_tag = grant_tag;
    queue.push_back(item);
  endfunction

  function bit busy_line(line_addr_t line);
    foreach (outstanding[id]) begin
      if (outstanding[id].snp.line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function int free_id();
    int start;
    start = $urandom_range(SNOOP_IDS - 1);
    for (int i = 0; i < SNOOP_IDS; i++) begin
      int id;
      id = (start + i) % SNOOP_IDS;
      if (!outstanding.exists(id)) begin
        return id;
      end
    end
    return -1;
  endfunction

  function void drive();
    if (!presenting && queue.size() > 0 && outstanding.size() < SNOOP_LIMIT && !busy_line(
            queue[0].line
        )) begin
      snoop_item_t item;
      snoop_state_t state;
      int id;
      id = free_id();
      item = queue.pop_front();
      current.op = item.op;
      current.id = SNP_ID_W'(id);
      current.line = item.line;
      if (item.mode == PENDING_AUTO) begin
        current.grant_pending = home.gp_valid.exists(item.line) && home.gp_valid[item.line];
        current.grant_tag = current.grant_pending ? home.gp_tag[item.line] : '0;
      end else begin
        current.grant_pending = item.grant_pending;
        current.grant_tag = item.grant_tag;
      end
      state.snp = current;
      state.present_cycle = now;
      state.accepted = 1'b0;
      state.held = current.grant_pending && home.tag_waiting(current.grant_tag, current.line);
      state.stalls = 0;
      state.late = 1'b0;
      outstanding[id] = state;
      presenting = 1'b1;
    end
    vif.snp_valid = presenting;
    vif.snp = presenting ? current : '0;
    vif.rsp_ready = $urandom_range(99) < ready_percent;
    data_vif.ready = $urandom_range(99) < ready_percent;
  endfunction

  function longint deadline(snoop_state_t state);
    longint start;
    longint release_cycle;
    start = state.present_cycle;
    if (state.held) begin
      if (!home.released_at(state.snp.grant_tag, release_cycle)) begin
        return -1;
      end
      if (release_cycle > start) begin
        start = release_cycle;
      end
    end
    return start + bound + state.stalls;
  endfunction

  function void sample ();
    if (vif.snp_valid && vif.snp_ready) begin
      outstanding[int'(current.id)].accepted = 1'b1;
      if (model.trace) begin
        $display("TRACE %0d snoop id %0d op %0d line %h grant_pending %0d tag %h held %0d", now,
                 current.id, current.op, current.line, current.grant_pending, current.grant_tag,
                 outstanding[int'(current.id)].held);
      end
      presenting = 1'b0;
    end
    if (last_stalled) begin
      if (!(vif.rsp_valid && vif.rsp == last_rsp)) begin
        sea_bank_log::error("snoop answer withdrawn or changed while stalled");
      end else if (outstanding.exists(int'(last_rsp.id))) begin
        outstanding[int'(last_rsp.id)].stalls++;
      end
    end
    if (data_vif.valid && !data_vif.ready && outstanding.exists(int'(data_vif.beat.tag[3:0]))) begin
      outstanding[int'(data_vif.beat.tag[3:0])].stalls++;
    end
    if (vif.rsp_valid && vif.rsp_ready) begin
      take_header(vif.rsp);
    end
    if (data_vif.valid && data_vif.ready) begin
      take_beat(data_vif.beat);
    end
    last_stalled = vif.rsp_valid && !vif.rsp_ready;
    last_rsp = vif.rsp;
    foreach (outstanding[id]) begin
      longint limit;
      limit = deadline(outstanding[id]);
      if (limit >= 0 && now > limit && !outstanding[id].late) begin
        outstanding[id].late = 1'b1;
        sea_bank_log::error($sformatf(
                            "snoop id %0d op %0d line %h (grant_pending %0d, held %0d) not answered within %0d cycles",
                            id,
                            outstanding[id].snp.op,
                            outstanding[id].snp.line,
                            outstanding[id].snp.grant_pending,
                            outstanding[id].held,
                            bound
                            ));
      end
    end
  endfunction

  function void take_header(bank_snprsp_t rsp);
    int unsigned id;
    id = rsp.id;
    if (headers.exists(id)) begin
      sea_bank_log::error($sformatf("second snoop answer header for id %0d", id));
    end
    headers[id] = rsp;
    // the home takes the new state from the header; forwarded data updates memory once both
    // beats are in
    if (rsp.op inside {SRSP_I_FWD_M, SRSP_S_FWD_M} && outstanding.exists(
            id
        ) && outstanding[id].accepted) begin
      home.on_snoop_answer(outstanding[id].snp.line, outstanding[id].snp.op, rsp.op);
    end
    complete(id);
  endfunction

  function void take_beat(d2h_data_t beat);
    int unsigned id;
    id = int'(beat.tag[3:0]);
    if (beat.kind != DDATA_SNOOP || beat.tag[LINK_TAG_W-1:4] != '0) begin
      sea_bank_log::error($sformatf("snoop data beat of kind %0d tag %h", beat.kind, beat.tag));
    end
    if (!beat_seen.exists(id)) begin
      beat_seen[id]   = 2'b00;
      beat_poison[id] = 2'b00;
      beat_data[id]   = '0;
    end
    if (beat_seen[id][beat.beat]) begin
      sea_bank_log::error($sformatf("snoop id %0d: beat %0d sent twice", id, beat.beat));
    end
    beat_seen[id][beat.beat] = 1'b1;
    beat_poison[id][beat.beat] = beat.poison;
    beat_data[id][beat.beat*BEAT_W+:BEAT_W] = beat.data;
    complete(id);
  endfunction

  function void complete(int unsigned id);
    bank_snprsp_t rsp;
    bit forwards;
    if (!headers.exists(id)) begin
      return;
    end
    rsp = headers[id];
    forwards = rsp.op inside {SRSP_I_FWD_M, SRSP_S_FWD_M};
    if (!forwards) begin
      if (beat_seen.exists(id)) begin
        sea_bank_log::error($sformatf("snoop id %0d answered %0d with data beats", id, rsp.op));
        beat_seen.delete(id);
      end
      headers.delete(id);
      answer(rsp, '0, 1'b0);
      return;
    end
    if (!beat_seen.exists(id) || beat_seen[id] != 2'b11) begin
      return;
    end
    if (beat_poison[id][0] != beat_poison[id][1]) begin
      sea_bank_log::error($sformatf("snoop id %0d: beats disagree on poison", id));
    end
    headers.delete(id);
    answer(rsp, beat_data[id], beat_poison[id][0]);
    beat_seen.delete(id);
  endfunction

  function void answer(bank_snprsp_t rsp, line_data_t data, logic poison);
    snoop_state_t state;
    snoop_answer_t entry;
    line_addr_t line;
    longint release_cycle;
    int unsigned id;
    id = rsp.id;
    if (model.trace) begin
      $display("TRACE %0d snoop answer id %0d op %0d poison %0d data %h", now, id, rsp.op, poison,
               data);
    end
    if (!outstanding.exists(id) || !outstanding[id].accepted) begin
      sea_bank_log::error($sformatf("snoop answer for id %0d, which is not outstanding", id));
      return;
    end
    state = outstanding[id];
    line  = state.snp.line;
    if (state.snp.op == SNP_INV && rsp.op inside {SRSP_S, SRSP_S_FWD_M}) begin
      sea_bank_log::error($sformatf(
                          "SnpInv of line %h answered %0d, which keeps a copy", line, rsp.op));
    end
    if (state.held) begin
      if (!home.released_at(state.snp.grant_tag, release_cycle)) begin
        sea_bank_log::error($sformatf(
                            "snoop of line %h answered before the grant of tag %h it must wait for arrived",
                            line,
                            state.snp.grant_tag
                            ));
      end
    end
    if (rsp.op inside {SRSP_I_FWD_M, SRSP_S_FWD_M}) begin
      if (!poison && !model.is_candidate(line, data)) begin
        sea_bank_log::error($sformatf("snoop of line %h forwarded data the line never held", line));
      end
      home.memory[line] = data;
      home.memory_poison[line] = poison;
    end else if (!home.poisoned(line) && !model.is_candidate(line, home.memory_of(line))) begin
      sea_bank_log::error(
          $sformatf(
          "snoop of line %h answered %0d without data while the bank holds newer data", line, rsp.op
          ));
    end
    if (!(rsp.op inside {SRSP_I_FWD_M, SRSP_S_FWD_M})) begin
      home.on_snoop_answer(line, state.snp.op, rsp.op);
    end
    entry.snp = state.snp;
    entry.rsp = rsp;
    entry.data = data;
    entry.poison = poison;
    entry.cycle = now;
    entry.held = state.held;
    entry.latency = now - state.present_cycle - state.stalls;
    if (state.held && home.released_at(
            state.snp.grant_tag, release_cycle
        ) && release_cycle > state.present_cycle) begin
      entry.latency = now - release_cycle - state.stalls;
    end
    if (entry.latency > worst_latency) begin
      worst_latency = entry.latency;
    end
    answers.push_back(entry);
    outstanding.delete(id);
    home.last_activity = now;
    maybe_mutate(line, state.snp.op);
  endfunction

  // another agent writes a line the bank has given up and has no request for
  function void maybe_mutate(line_addr_t line, h2d_snp_op_e op);
    if (op != SNP_INV || $urandom_range(99) >= mutate_percent) begin
      return;
    end
    model.touch(line);
    if (model.outstanding[line] != 0 || home.busy(line) || home.directory_of(line) != MESI_I) begin
      return;
    end
    foreach (home.arrivals[i]) begin
      if (home.arrivals[i].line == line) begin
        return;
      end
    end
    foreach (home.parked[i]) begin
      if (home.parked[i].line == line) begin
        return;
      end
    end
    begin
      line_data_t value;
      value = random_line();
      home.memory[line] = value;
      home.memory_poison[line] = 1'b0;
      model.mutate(line, value);
      mutations++;
    end
  endfunction

  function bit idle();
    return queue.size() == 0 && outstanding.size() == 0 && headers.size() == 0
        && beat_seen.size() == 0;
  endfunction

  function bit find_answer(line_addr_t line, int unsigned nth, output snoop_answer_t found);
    int unsigned seen;
    seen = 0;
    foreach (answers[i]) begin
      if (answers[i].snp.line == line) begin
        if (seen == nth) begin
          found = answers[i];
          return 1'b1;
        end
        seen++;
      end
    end
    return 1'b0;
  endfunction
endclass
