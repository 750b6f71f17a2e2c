typedef struct {
  bit              valid;
  line_t           line;
  d2h_req_op_e     op;
  int unsigned     gen;
  bit              queued;
  bit              sent;
  bit              answered;
  h2d_rsp_t        response;
  bit [1:0]        beats;
  line_data_t      data;
  bit              poison;
  bit              store;
  bit              prefetch;
  line_data_t      store_data;
  bit [63:0]       store_mask;
  longint unsigned resend_at;
} standin_mshr_t;

typedef struct {
  bit         valid;
  line_t      line;
  line_data_t data;
  bit         poison;
} standin_victim_t;

typedef struct {
  h2d_snp_t    snoop;
  longint unsigned ready;
} standin_snoop_t;

typedef struct {
  d2h_req_t    message;
  int unsigned mshr;
} standin_request_t;

typedef enum int {
  STANDIN_CORRECT,
  STANDIN_EXCEED_CREDIT,
  STANDIN_EARLY_ANSWER,
  STANDIN_SLOW_ANSWER,
  STANDIN_BAD_TAG,
  STANDIN_DOUBLE_REQUEST
} standin_fault_e;

// behavioural device for the selftest of the host classes only, never the design
class sea_device_standin;

  localparam int unsigned BANKS = 2;
  localparam int unsigned MSHRS_PER_BANK = 2;
  localparam int unsigned VICTIMS = 2;

  // knobs
  bit                    enabled                                             = 1'b1;
  int unsigned           op_percent                                          = 20;
  int unsigned           store_percent                                       = 50;
  int unsigned           evict_percent                                       = 3;
  int unsigned           prefetch_percent                                    = 30;
  int unsigned           credit_return_percent                               = 100;
  int unsigned           answer_delay_max                                    = 8;
  int unsigned           request_spacing                                     = 1;
  int unsigned           sweep_cycles                                        = 20;
  standin_fault_e        fault                                               = STANDIN_CORRECT;

  string                 name                                                = "device_standin";
  sea_device_dmem        dmem;
  virtual sea_link_tb_if vif;
  sea_selftest_memory    memory;
  sea_host_random        random;
  line_t                 pool                    [                   $];
  longint unsigned       cycle;

  // state
  bit                    up;
  bit                    reset_sent;
  int unsigned           sweep_left;
  mesi_e                 state                   [              line_t];
  line_data_t            data                    [              line_t];
  bit                    poison                  [              line_t];
  standin_mshr_t         mshrs                   [BANKS*MSHRS_PER_BANK];
  standin_mshr_t         idle_mshr;
  standin_victim_t       idle_victim;
  int unsigned           gens                    [BANKS*MSHRS_PER_BANK];
  standin_victim_t       victims                 [       BANKS*VICTIMS];
  standin_snoop_t        answers                 [                   $];
  h2d_snp_t              held_items[int unsigned]                       [$];
  standin_request_t      requests                [                   $];
  d2h_snprsp_t           snoop_responses         [                   $];
  d2h_data_t             snoop_beats             [                   $];
  d2h_data_t             writeback_beats         [                   $];
  int unsigned           credits                 [            CHANNELS];
  int unsigned           owed                    [            CHANNELS];
  longint unsigned       last_request;
  bit                    fault_done;

  // statistics
  int unsigned           loads;
  int unsigned           stores;
  int unsigned           snoops;
  int unsigned           held_snoops;
  int unsigned           retries;
  int unsigned           dirty_evictions;
  int unsigned           link_resets;

  function new(virtual sea_link_tb_if vif, longint unsigned seed, sea_selftest_memory memory);
    this.vif = vif;
    this.memory = memory;
    random = new(seed ^ 64'h6465_7669_6365);
  endfunction

  function mesi_e state_of(line_t line);
    return state.exists(line) ? state[line] : MESI_I;
  endfunction

  function bit idle();
    foreach (mshrs[index]) begin
      if (mshrs[index].valid) begin
        return 1'b0;
      end
    end
    foreach (victims[index]) begin
      if (victims[index].valid) begin
        return 1'b0;
      end
    end
    return (dmem == null || dmem.idle()) && answers.size() == 0 && requests.size() == 0 && snoop_responses.size() == 0 &&
        snoop_beats.size() == 0 && writeback_beats.size() == 0;
  endfunction

  local function void clear();
    state.delete();
    data.delete();
    poison.delete();
    foreach (mshrs[index]) begin
      mshrs[index] = idle_mshr;
      gens[index]  = 0;
    end
    foreach (victims[index]) begin
      victims[index] = idle_victim;
    end
    answers.delete();
    held_items.delete();
    requests.delete();
    snoop_responses.delete();
    snoop_beats.delete();
    writeback_beats.delete();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      credits[channel] = 0;
      owed[channel] = 0;
    end
    if (dmem != null) begin
      dmem.clear();
    end
    up = 1'b0;
    reset_sent = 1'b0;
    sweep_left = sweep_cycles;
  endfunction

  task run();
    clear();
    drive(0, '0, 0, '0, 0, '0, '0);
    forever begin
      @(posedge vif.clk);
      cycle++;
      step();
    end
  endtask

  local function void step();
    d2h_req_t request;
    d2h_snprsp_t response;
    d2h_data_t beat;
    bit request_valid;
    bit response_valid;
    bit beat_valid;
    bit [CHANNELS-1:0] pulse;
    d2h_rsp_t host_response;
    bit host_response_valid;

    if (!vif.rst_n) begin
      clear();
      drive(0, '0, 0, '0, 0, '0, '0);
      return;
    end

    // link reset after the sweep
    if (!reset_sent) begin
      if (sweep_left != 0) begin
        sweep_left--;
        drive(0, '0, 0, '0, 0, '0, '0);
        return;
      end
      reset_sent = 1'b1;
      link_resets++;
      request.op   = DREQ_LINK_RESET;
      request.tag  = '0;
      request.line = '0;
      drive(1, request, 0, '0, 0, '0, '0);
      return;
    end
    if (!up) begin
      if (vif.h2d_rsp_valid && vif.h2d_rsp_opcode == HRSP_LINK_RESET_ACK) begin
        up = 1'b1;
      end
      drive(0, '0, 0, '0, 0, '0, '0);
      return;
    end

    receive();
    complete_mshrs();
    if (dmem != null) begin
      dmem.cycle = cycle;
      if (enabled) begin
        dmem.step(pool);
      end else begin
        dmem.step('{});
      end
      flush_page();
    end
    if (enabled) begin
      new_operation();
      if (random.percent(evict_percent)) begin
        evict();
      end
    end
    answer_snoops();
    resend();

    // egress, snoop data ahead of writeback data
    if (requests.size() != 0 && cycle >= last_request + request_spacing &&
        (credits[D2H_REQ] != 0 || fault == STANDIN_EXCEED_CREDIT)) begin
      standin_request_t item;
      item = requests.pop_front();
      request = item.message;
      request_valid = 1'b1;
      last_request = cycle;
      if (credits[D2H_REQ] != 0) begin
        credits[D2H_REQ]--;
      end
      if (!item.message.tag.victim) begin
        mshrs[item.mshr].sent = 1'b1;
      end
    end
    if (snoop_responses.size() != 0 && credits[D2H_SNPRSP] != 0) begin
      response = snoop_responses.pop_front();
      response_valid = 1'b1;
      credits[D2H_SNPRSP]--;
      if (response.op inside {SRSP_I, SRSP_S}) begin
        owed[H2D_SNP]++;
      end
    end
    if (snoop_beats.size() != 0 && credits[D2H_DATA] != 0) begin
      beat = snoop_beats.pop_front();
      beat_valid = 1'b1;
      credits[D2H_DATA]--;
      if (beat.beat) begin
        owed[H2D_SNP]++;
      end
    end else if (writeback_beats.size() != 0 && credits[D2H_DATA] != 0) begin
      beat = writeback_beats.pop_front();
      beat_valid = 1'b1;
      credits[D2H_DATA]--;
    end else if (dmem != null && dmem.read_beats.size() != 0 && credits[D2H_DATA] != 0) begin
      beat = dmem.read_beats.pop_front();
      beat_valid = 1'b1;
      credits[D2H_DATA]--;
    end
    if (dmem != null && credits[D2H_RSP] != 0 && dmem.next_response(host_response)) begin
      host_response_valid = 1'b1;
      credits[D2H_RSP]--;
    end
    if (dmem != null) begin
      owed[H2D_REQ] += dmem.owed_requests;
      dmem.owed_requests = 0;
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (owed[channel] != 0 && random.percent(credit_return_percent)) begin
        owed[channel]--;
        pulse[channel] = 1'b1;
      end
    end
    drive(request_valid, request, response_valid, response, beat_valid, beat, pulse,
          host_response_valid, host_response);
  endfunction

  local function void drive(bit request_valid, d2h_req_t request, bit response_valid,
                            d2h_snprsp_t response, bit beat_valid, d2h_data_t beat,
                            bit [CHANNELS-1:0] pulse, bit host_response_valid = 1'b0,
                            d2h_rsp_t host_response = '0);
    vif.d2h_req_valid <= request_valid;
    vif.d2h_req_opcode <= request.op;
    vif.d2h_req_tag <= request.tag;
    vif.d2h_req_line <= request.line;
    vif.d2h_snprsp_valid <= response_valid;
    vif.d2h_snprsp_opcode <= response.op;
    vif.d2h_snprsp_id <= response.id;
    vif.d2h_data_valid <= beat_valid;
    vif.d2h_data_kind <= beat.kind;
    vif.d2h_data_tag <= beat.tag;
    vif.d2h_data_beat <= beat.beat;
    vif.d2h_data_poison <= beat.poison;
    vif.d2h_data_data <= beat.data;
    vif.d2h_rsp_valid <= host_response_valid;
    vif.d2h_rsp_opcode <= host_response.op;
    vif.d2h_rsp_tag <= host_response.tag;
    vif.h2d_rsp_credit <= pulse[H2D_RSP];
    vif.h2d_snp_credit <= pulse[H2D_SNP];
    vif.h2d_data_credit <= pulse[H2D_DATA];
    vif.h2d_req_credit <= pulse[H2D_REQ];
  endfunction

  // ingress

  local function void receive();
    link_tag_t   tag;
    int unsigned index;
    if (vif.d2h_req_credit) begin
      credits[D2H_REQ]++;
    end
    if (vif.d2h_snprsp_credit) begin
      credits[D2H_SNPRSP]++;
    end
    if (vif.d2h_data_credit) begin
      credits[D2H_DATA]++;
    end
    if (vif.d2h_rsp_credit) begin
      credits[D2H_RSP]++;
    end
    if (dmem != null && vif.h2d_req_valid) begin
      h2d_req_t host_request;
      host_request.op = h2d_req_op_e'(vif.h2d_req_opcode);
      host_request.tag = vif.h2d_req_tag;
      host_request.line = vif.h2d_req_line;
      dmem.host_request(host_request);
    end
    if (dmem != null && vif.h2d_rsp_valid && vif.h2d_rsp_opcode == HRSP_BIAS_GRANT) begin
      owed[H2D_RSP]++;
      dmem.bias_grant();
    end else if (vif.h2d_rsp_valid) begin
      owed[H2D_RSP]++;
      tag = vif.h2d_rsp_tag;
      if (tag.victim) begin
        index = tag.bank * VICTIMS + tag.index;
        if (vif.h2d_rsp_opcode != HRSP_WB_ACK || !victims[index].valid) begin
          sea_tb_report::error(
              name, $sformatf(
              "unexpected response %s for %s", h2d_rsp_name(vif.h2d_rsp_opcode), tag_name(tag)));
        end
        victims[index].valid = 1'b0;
      end else begin
        index = tag.bank * MSHRS_PER_BANK + tag.index;
        if (!mshrs[index].valid || mshrs[index].gen != tag.gen || !mshrs[index].sent) begin
          sea_tb_report::error(
              name, $sformatf(
              "response %s for idle MSHR %s", h2d_rsp_name(vif.h2d_rsp_opcode), tag_name(tag)));
        end else begin
          mshrs[index].answered = 1'b1;
          mshrs[index].response.op = h2d_rsp_op_e'(vif.h2d_rsp_opcode);
          mshrs[index].response.with_data = vif.h2d_rsp_with_data;
        end
      end
    end
    if (dmem != null && vif.h2d_data_valid && vif.h2d_data_kind == HDATA_HOST_WR) begin
      h2d_data_t host_beat;
      owed[H2D_DATA]++;
      host_beat.kind = HDATA_HOST_WR;
      host_beat.tag = vif.h2d_data_tag;
      host_beat.beat = vif.h2d_data_beat;
      host_beat.poison = vif.h2d_data_poison;
      host_beat.mask = vif.h2d_data_mask;
      host_beat.data = vif.h2d_data_data;
      dmem.host_data(host_beat);
    end else if (vif.h2d_data_valid) begin
      owed[H2D_DATA]++;
      tag = vif.h2d_data_tag;
      index = tag.bank * MSHRS_PER_BANK + tag.index;
      mshrs[index].beats[vif.h2d_data_beat] = 1'b1;
      mshrs[index].data[vif.h2d_data_beat*BEAT_W+:BEAT_W] = vif.h2d_data_data;
      mshrs[index].poison |= vif.h2d_data_poison;
    end
    if (vif.h2d_snp_valid) begin
      h2d_snp_t snoop;
      snoops++;
      snoop.op = h2d_snp_op_e'(vif.h2d_snp_opcode);
      snoop.id = vif.h2d_snp_id;
      snoop.grant_pending = vif.h2d_snp_grant_pending;
      snoop.grant_tag = vif.h2d_snp_grant_tag;
      snoop.line = vif.h2d_snp_line;
      arrive(snoop);
    end
  endfunction

  // hold a grant-pending snoop only for a matching request that was sent and is unanswered
  local function void arrive(h2d_snp_t snoop);
    int unsigned index;
    standin_snoop_t item;
    index = snoop.grant_tag.bank * MSHRS_PER_BANK + snoop.grant_tag.index;
    if (snoop.grant_pending && fault != STANDIN_EARLY_ANSWER && snoop.grant_tag.bank < BANKS &&
        snoop.grant_tag.index < MSHRS_PER_BANK && mshrs[index].valid &&
        mshrs[index].line == snoop.line && mshrs[index].gen == snoop.grant_tag.gen &&
        mshrs[index].sent && !grant_complete(
            index
        )) begin
      held_snoops++;
      held_items[index].push_back(snoop);
      return;
    end
    item.snoop = snoop;
    item.ready = cycle + random.range(0, answer_delay_max);
    if (fault == STANDIN_SLOW_ANSWER) begin
      item.ready = cycle + 60;
    end
    answers.push_back(item);
  endfunction

  // the response and, for a grant with data, both beats
  local function bit grant_complete(int unsigned index);
    return mshrs[index].answered && (mshrs[index].response.op == HRSP_RETRY ||
                                     !mshrs[index].response.with_data ||
                                     mshrs[index].beats == 2'b11);
  endfunction

  local function void complete_mshrs();
    standin_mshr_t mshr;
    foreach (mshrs[index]) begin
      mshr = mshrs[index];
      if (!mshr.valid || !mshr.answered ||
          (mshr.response.with_data && mshr.response.op != HRSP_RETRY && mshr.beats != 2'b11)) begin
        continue;
      end

      // retry: send the same request again later
      if (mshr.response.op == HRSP_RETRY) begin
        retries++;
        mshrs[index].answered = 1'b0;
        mshrs[index].sent = 1'b0;
        mshrs[index].queued = 1'b0;
        mshrs[index].resend_at = cycle + random.range(1, 10);
        release_held(index);
        continue;
      end

      // install and perform the waiting operation
      if (mshr.response.with_data) begin
        data[mshr.line]   = mshr.data;
        poison[mshr.line] = mshr.poison;
      end else if (state_of(mshr.line) != MESI_S) begin
        sea_tb_report::error(
            name, $sformatf(
            "grant without data for line 0x%0h held %s", mshr.line, state_name(state_of(mshr.line))
            ));
      end
      if (!poison[mshr.line]) begin
        memory.check("device", mshr.line, data[mshr.line]);
      end
      case (mshr.response.op)
        HRSP_GRANT_S: state[mshr.line] = MESI_S;
        HRSP_GRANT_E: state[mshr.line] = mshr.prefetch ? MESI_S : MESI_E;
        default: state[mshr.line] = MESI_M;
      endcase
      if (mshr.store) begin
        if (state[mshr.line] == MESI_S) begin
          sea_tb_report::error(name, $sformatf("%s answered GrantS", d2h_req_name(mshr.op)));
        end else begin
          perform_store(mshr.line, mshr.store_data, mshr.store_mask);
        end
      end else begin
        loads++;
      end
      mshrs[index].valid = 1'b0;
      release_held(index);
    end
  endfunction

  local function void release_held(int unsigned index);
    standin_snoop_t item;
    if (!held_items.exists(index)) begin
      return;
    end
    foreach (held_items[index][position]) begin
      item.snoop = held_items[index][position];
      item.ready = cycle + random.range(0, 3);
      if (fault == STANDIN_SLOW_ANSWER) begin
        item.ready = cycle + 60;
      end
      answers.push_back(item);
    end
    held_items.delete(index);
  endfunction

  local function void perform_store(line_t line, line_data_t value, bit [63:0] mask);
    stores++;
    data[line] = merge_line(data[line], value, mask);
    if (mask == '1) begin
      poison[line] = 1'b0;
    end
    state[line] = MESI_M;
    memory.store(line, value, mask);
  endfunction

  // snoop answers against the current state, one a cycle
  local function void answer_snoops();
    standin_snoop_t item;
    d2h_snprsp_t response;
    bit from_victim;
    line_data_t value;
    bit value_poison;
    line_t line;
    if (answers.size() == 0 || answers[0].ready > cycle) begin
      return;
    end
    item = answers.pop_front();
    line = item.snoop.line;
    response.id = item.snoop.id;
    from_victim = 1'b0;
    foreach (victims[index]) begin
      if (victims[index].valid && victims[index].line == line) begin
        from_victim = 1'b1;
        value = victims[index].data;
        value_poison = victims[index].poison;
      end
    end
    if (from_victim) begin
      response.op = SRSP_I_FWD_M;
    end else begin
      case (state_of(
          line
      ))
        MESI_M: begin
          response.op = item.snoop.op == SNP_INV ? SRSP_I_FWD_M : SRSP_S_FWD_M;
          value = data[line];
          value_poison = poison[line];
        end
        MESI_E, MESI_S: response.op = item.snoop.op == SNP_INV ? SRSP_I : SRSP_S;
        default: response.op = SRSP_I;
      endcase
      if (state_of(line) != MESI_I) begin
        state[line] = response.op inside {SRSP_I, SRSP_I_FWD_M} ? MESI_I : MESI_S;
      end
    end
    snoop_responses.push_back(response);
    if (response.op inside {SRSP_I_FWD_M, SRSP_S_FWD_M}) begin
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        d2h_data_t item_beat;
        item_beat.kind = DDATA_SNOOP;
        item_beat.tag = LINK_TAG_W'(item.snoop.id);
        item_beat.beat = beat[0];
        item_beat.poison = value_poison;
        item_beat.data = value[beat*BEAT_W+:BEAT_W];
        snoop_beats.push_back(item_beat);
      end
    end
  endfunction

  // a random load or store to the pool
  local function void new_operation();
    line_t line;
    bit store;
    line_data_t value;
    bit [63:0] mask;
    if (pool.size() == 0 || !random.percent(op_percent)) begin
      return;
    end
    line = pool[random.below(pool.size())];
    if (busy(line) || (dmem != null && dmem.owns(line) && !dmem.host_bias(line))) begin
      return;
    end
    store = random.percent(store_percent);
    value = random.line_data();
    mask  = random.percent(50) ? '1 : (random.next() | 64'h1);
    if (!store) begin
      if (state_of(line) != MESI_I) begin
        loads++;
        if (!poison[line]) begin
          memory.check("device", line, data[line]);
        end
      end else begin
        allocate(line, DREQ_RD_SHARED, 1'b0, value, mask);
      end
    end else begin
      case (state_of(
          line
      ))
        MESI_M, MESI_E: perform_store(line, value, mask);
        MESI_S: allocate(line, DREQ_UPGRADE, 1'b1, value, mask);
        default: allocate(line, DREQ_RD_OWN, 1'b1, value, mask);
      endcase
    end
  endfunction

  local function bit busy(line_t line);
    foreach (mshrs[index]) begin
      if (mshrs[index].valid && mshrs[index].line == line) begin
        return 1'b1;
      end
    end
    foreach (victims[index]) begin
      if (victims[index].valid && victims[index].line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  local function void allocate(line_t line, d2h_req_op_e op, bit store, line_data_t value,
                               bit [63:0] mask);
    int unsigned bank;
    int unsigned index;
    bank = line[0];
    for (int slot = 0; slot < MSHRS_PER_BANK; slot++) begin
      index = bank * MSHRS_PER_BANK + slot;
      if (!mshrs[index].valid) begin
        gens[index] = (gens[index] + 1) % 4;
        mshrs[index] = idle_mshr;
        mshrs[index].valid = 1'b1;
        mshrs[index].line = line;
        mshrs[index].op = op;
        mshrs[index].gen = gens[index];
        mshrs[index].store = store;
        mshrs[index].prefetch = !store && random.percent(prefetch_percent);
        mshrs[index].store_data = value;
        mshrs[index].store_mask = mask;
        queue_request(index);
        if (fault == STANDIN_DOUBLE_REQUEST && !fault_done) begin
          fault_done = 1'b1;
          queue_request(index);
        end
        return;
      end
    end
  endfunction

  local function void queue_request(int unsigned index);
    standin_request_t item;
    item.message.op = mshrs[index].op;
    item.message.tag =
        make_tag(0, index / MSHRS_PER_BANK, index % MSHRS_PER_BANK, mshrs[index].gen);
    item.message.line = mshrs[index].line;
    if (fault == STANDIN_BAD_TAG && !fault_done) begin
      fault_done = 1'b1;
      item.message.tag.bank = 3'd5;
    end
    item.mshr = index;
    mshrs[index].queued = 1'b1;
    requests.push_back(item);
  endfunction

  local function void resend();
    foreach (mshrs[index]) begin
      if (mshrs[index].valid && !mshrs[index].queued && cycle >= mshrs[index].resend_at) begin
        queue_request(index);
      end
    end
  endfunction

  // evict a random line: clean ones silently, dirty ones through a victim entry
  local function void evict();
    line_t line;
    int unsigned bank;
    standin_request_t item;
    line = pool[random.below(pool.size())];
    if (busy(line) || state_of(line) == MESI_I) begin
      return;
    end
    if (state[line] != MESI_M) begin
      state[line] = MESI_I;
      return;
    end
    if (dmem != null && dmem.owns(line)) begin
      dmem.victim_write(line, data[line], poison[line]);
      state[line] = MESI_I;
      return;
    end
    bank = line[0];
    for (int slot = 0; slot < VICTIMS; slot++) begin
      if (!victims[bank*VICTIMS+slot].valid) begin
        dirty_evictions++;
        victims[bank*VICTIMS+slot] = '{
            valid: 1'b1,
            line: line,
            data: data[line],
            poison: poison[line]
        };
        state[line] = MESI_I;
        item.message.op = DREQ_DIRTY_EVICT;
        item.message.tag = make_tag(1, bank, slot, 0);
        item.message.line = line;
        item.mshr = 0;
        requests.push_back(item);
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          d2h_data_t item_beat;
          item_beat.kind = DDATA_WRITEBACK;
          item_beat.tag = item.message.tag;
          item_beat.beat = beat[0];
          item_beat.poison = poison[line];
          item_beat.data = data[line][beat*BEAT_W+:BEAT_W];
          writeback_beats.push_back(item_beat);
        end
        return;
      end
    end
  endfunction

  // a page flipping to device bias: drop the stand-in's copies, then send BiasAcquire
  local function void flush_page();
    standin_request_t item;
    line_t first;
    bit waiting;
    foreach (state[line]) begin
      if (dmem.flushing(line) && state[line] != MESI_I && !busy(line)) begin
        if (state[line] == MESI_M) begin
          dmem.victim_write(line, data[line], poison[line]);
        end
        state[line] = MESI_I;
      end
    end
    foreach (mshrs[index]) begin
      if (mshrs[index].valid && dmem.flushing(mshrs[index].line)) begin
        waiting = 1'b1;
      end
    end
    foreach (state[line]) begin
      if (dmem.flushing(line) && state[line] != MESI_I) begin
        waiting = 1'b1;
      end
    end
    if (!waiting && dmem.acquire_ready(first)) begin
      item.message.op = DREQ_BIAS_ACQ;
      item.message.tag = '1;
      item.message.line = first;
      item.mshr = 0;
      requests.push_back(item);
    end
  endfunction

  function void boost_credit();
    credits[D2H_REQ]++;
  endfunction

  function string statistics();
    return $sformatf(
        {
          "loads %0d, stores %0d, snoops %0d (%0d held), retries %0d, ",
          "dirty evictions %0d, link resets %0d"
        },
        loads,
        stores,
        snoops,
        held_snoops,
        retries,
        dirty_evictions,
        link_resets
    );
  endfunction

endclass
