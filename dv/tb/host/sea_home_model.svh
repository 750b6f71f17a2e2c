// directory entry for one line
class sea_home_line;
  mesi_e       device;
  bit          grant_pending;
  link_tag_t   grant_tag;
  bit          device_lost_ownership;
  bit          snoop_busy;
  bit          snoop_wanted;
  int unsigned snoop_id;
  int unsigned open_requests;
  d2h_req_t    deferred              [$];
  bit          peer_waiting;
  bit          peer_exclusive;
  bit          peer_race;

  function new();
    device = MESI_I;
  endfunction
endclass

// one outstanding snoop to the device
typedef struct {
  line_t          line;
  h2d_snp_op_e    op;
  mesi_e          device_at_send;
  bit             answered;
  d2h_snprsp_op_e answer;
  bit [1:0]       beats;
  bit             poison;
  line_data_t     data;
} home_snoop_t;

// one writeback being assembled from its header and two data beats
typedef struct {
  bit              header;
  bit              owner;
  bit              stale;
  d2h_req_op_e     op;
  line_t           line;
  longint unsigned arrival;
  bit [1:0]        beats;
  bit              poison;
  line_data_t      data;
} home_writeback_t;

typedef struct {
  longint unsigned ready;
  h2d_rsp_t        message;
  line_t           line;
  bit              closes_request;
} home_rsp_item_t;

typedef struct {
  longint unsigned ready;
  bit              decided;
  h2d_snp_t        message;
} home_snp_item_t;

typedef struct {
  longint unsigned ready;
  longint unsigned target;
  h2d_data_t message;
} home_data_item_t;

class sea_home_model;

  // latency knobs
  bit fixed_latency = 1'b1;
  int unsigned latency = 160;
  int unsigned snoop_delay = 1;
  int unsigned delay_min[CHANNELS] = '{1, 1, 1, 1};
  int unsigned delay_max[CHANNELS] = '{200, 60, 200, 60};

  // protocol knobs
  int unsigned retry_percent = 0;
  int unsigned grant_e_percent = 50;
  int unsigned own_grant_e_percent = 0;
  int unsigned snoop_race_percent = 0;
  bit grant_pending_at_issue = 1'b0;
  bit snoop_hold = 1'b0;
  int unsigned starve_percent[CHANNELS] = '{0, 0, 0, 0};
  int unsigned starve_max_cycles = 40;
  int unsigned credit_return_limit = 4;
  int unsigned beat_shuffle_percent = 0;
  int unsigned writeback_delay = 0;
  int unsigned link_reset_ack_delay = 0;
  int unsigned credit_delay[CHANNELS] = '{0, 0, 0, 0};
  bit expect_dirty_writeback = 1'b0;
  longint unsigned request_watchdog = 20000;

  // deliberate testbench faults, each must make a test fail
  bit fault_grant_peer_over_device = 1'b0;
  bit fault_withhold_data_credit = 1'b0;

  // faulty home mode: stray link responses, none of which the device may take
  sea_home_faults faults;

  // environment
  string name = "home";
  longint unsigned seed;
  sea_host_random random;
  sea_mem_observer observer;
  sea_peer_agent peer;
  sea_home_device device;
  virtual sea_link_tb_if vif;
  longint unsigned cycle;

  // state
  link_phase_e phase;
  sea_home_line lines[line_t];
  line_data_t memory[line_t];
  bit memory_poison[line_t];
  home_snoop_t snoops[int unsigned];
  bit snoop_grant_pending[int unsigned];
  link_tag_t snoop_grant_tag[int unsigned];
  home_writeback_t writebacks[link_tag_t];
  line_t grant_slots[bit [BANK_IDX_W+MSHR_IDX_W-1:0]];
  longint unsigned open_tags[link_tag_t];
  line_t snoop_backlog[$];
  link_tag_t last_tag[bit [BANK_IDX_W+MSHR_IDX_W-1:0]];
  longint unsigned watchdog_reported[link_tag_t];
  link_tag_t waiting_writebacks[$];

  // transmit queues and credits
  home_rsp_item_t rsp_queue[$];
  home_snp_item_t snp_queue[$];
  home_data_item_t data_queue[$];
  h2d_rsp_t reset_ack_pending[$];
  int unsigned h2d_credits[CHANNELS];
  int unsigned d2h_initial[CHANNELS];
  longint unsigned d2h_owed[CHANNELS][$];
  int unsigned starve_left[CHANNELS];
  longint unsigned last_ready[CHANNELS];

  // statistics
  int unsigned link_resets;
  longint unsigned link_reset_cycle;
  int unsigned grants[3];
  int unsigned data_grants;
  int unsigned lost_copy_upgrades;
  int unsigned retries;
  int unsigned forced_retries;
  int unsigned held_tag_retries;
  int unsigned deferred_requests;
  int unsigned writebacks_owner;
  int unsigned writebacks_stale;
  int unsigned snoops_sent;
  int unsigned snoops_grant_pending;
  int unsigned race_snoops;
  int unsigned poisoned_lines;
  int unsigned late_grants;
  int unsigned dropped_dirty_requests;
  int unsigned dropped_dirty_snoops;
  int unsigned swapped_beats;
  int unsigned interleaved_beats;
  longint unsigned grant_lateness_max;

  function new(virtual sea_link_tb_if vif, longint unsigned seed, sea_mem_observer observer = null);
    this.vif = vif;
    this.seed = seed;
    this.observer = observer;
    random = new(seed ^ 64'h686f_6d65);
    phase = LINK_DOWN;
  endfunction

  // memory image

  function line_data_t read_memory(line_t line);
    if (memory.exists(line)) begin
      return memory[line];
    end
    return initial_line(seed, line);
  endfunction

  function bit read_poison(line_t line);
    return memory_poison.exists(line) ? memory_poison[line] : 1'b0;
  endfunction

  function void write_memory(line_t line, line_data_t data, bit poison);
    if (device != null) begin
      device.write_back(line, data, poison);
    end
    memory[line] = data;
    memory_poison[line] = poison;
  endfunction

  function sea_home_line entry(line_t line);
    if (!lines.exists(line)) begin
      lines[line] = new();
    end
    return lines[line];
  endfunction

  function mesi_e device_state(line_t line);
    return lines.exists(line) ? lines[line].device : MESI_I;
  endfunction

  function bit link_up();
    return phase == LINK_UP;
  endfunction

  local function void error(string message);
    sea_tb_report::error(name, message);
  endfunction

  local function string line_name(line_t line);
    return $sformatf("line 0x%0h", line);
  endfunction

  // receive one cycle of the link
  function void receive(link_cycle_t sample);
    if ((cycle & 1023) == 0) begin
      watchdog();
    end
    receive_credits(sample);
    if (sample.d2h_data_valid) begin
      receive_data(sample.d2h_data);
    end
    if (sample.d2h_snprsp_valid) begin
      receive_snoop_response(sample.d2h_snprsp);
    end
    if (sample.d2h_req_valid) begin
      receive_request(sample.d2h_req);
    end
    if (sample.d2h_rsp_valid && device != null) begin
      owe(D2H_RSP);
      device.receive_response(sample.d2h_rsp);
    end else if (sample.d2h_rsp_valid) begin
      error($sformatf(
            "device response opcode %0d tag %0d, but the home sent no host request",
            sample.d2h_rsp.op,
            sample.d2h_rsp.tag
            ));
      owe(D2H_RSP);
    end
    retry_snoop_backlog();
    if (writebacks.size() != 0) begin
      foreach (writebacks[tag]) begin
        waiting_writebacks.push_back(tag);
      end
      while (waiting_writebacks.size() != 0) begin
        complete_writeback(waiting_writebacks.pop_front());
      end
    end
  endfunction

  local function void receive_credits(link_cycle_t sample);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (sample.h2d_credit[channel] && phase == LINK_UP) begin
        h2d_credits[channel]++;
        if (h2d_credits[channel] > H2D_INITIAL_CREDITS[channel]) begin
          error($sformatf(
                "device returned a credit on h2d channel %0d beyond its %0d buffers",
                channel,
                H2D_INITIAL_CREDITS[channel]
                ));
          h2d_credits[channel] = H2D_INITIAL_CREDITS[channel];
        end
      end
    end
  endfunction

  local function void owe(int channel);
    if (phase != LINK_UP) begin
      return;
    end
    if (channel == D2H_DATA && fault_withhold_data_credit) begin
      fault_withhold_data_credit = 1'b0;
      return;
    end
    d2h_owed[channel].push_back(cycle);
  endfunction

  local function bit expect_link_up(string what);
    if (phase == LINK_UP) begin
      return 1'b1;
    end
    error($sformatf("device sent %s before LinkResetAck", what));
    return 1'b0;
  endfunction

  // device requests

  local function void receive_request(d2h_req_t request);
    sea_home_line line;
    if (request.op == DREQ_LINK_RESET) begin
      link_reset();
      return;
    end
    if (!expect_link_up(d2h_req_name(request.op))) begin
      return;
    end
    if (device != null && request.op == DREQ_BIAS_ACQ) begin
      owe(D2H_REQ);
      device.bias_acquire(request);
      return;
    end
    if (device != null) begin
      device.device_request(request);
    end
    if (!(request.op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE, DREQ_DIRTY_EVICT,
                             DREQ_WB_CLEAN})) begin
      error($sformatf(
            "%s tag %s %s is not handled by this home (host memory only)",
            d2h_req_name(
                request.op
            ),
            tag_name(
                request.tag
            ),
            line_name(
                request.line
            )
            ));
      owe(D2H_REQ);
      return;
    end

    // request tag and per-line rules
    if (request.tag.victim != (request.op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN})) begin
      error($sformatf(
            "%s carries tag %s with the wrong victim bit",
            d2h_req_name(
                request.op
            ),
            tag_name(
                request.tag
            )
            ));
    end
    if (open_tags.exists(request.tag)) begin
      error($sformatf(
            "%s reuses tag %s while its request from cycle %0d is unanswered",
            d2h_req_name(
                request.op
            ),
            tag_name(
                request.tag
            ),
            open_tags[request.tag]
            ));
    end
    line = entry(request.line);
    if (line.open_requests != 0) begin
      error($sformatf(
            "%s %s tag %s while another request for the line is unanswered",
            d2h_req_name(
                request.op
            ),
            line_name(
                request.line
            ),
            tag_name(
                request.tag
            )
            ));
    end
    open_tags[request.tag] = cycle;
    if (!request.tag.victim) begin
      last_tag[{request.tag.bank, request.tag.index}] = request.tag;
    end
    line.open_requests++;
    line.grant_pending = 1'b0;

    // a new request from the granted MSHR shows that the grant has arrived
    if (!request.tag.victim && grant_slots.exists({request.tag.bank, request.tag.index})) begin
      clear_grant_slot({request.tag.bank, request.tag.index});
    end

    // writebacks are never deferred, their data may already be here
    if (request.op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN}) begin
      if (writebacks.exists(request.tag) && writebacks[request.tag].header) begin
        error($sformatf("second writeback header for tag %s", tag_name(request.tag)));
      end
      writebacks[request.tag].header = 1'b1;
      writebacks[request.tag].owner = state_level(line.device) == 2;
      writebacks[request.tag].stale = line.device_lost_ownership;
      writebacks[request.tag].op = request.op;
      writebacks[request.tag].line = request.line;
      writebacks[request.tag].arrival = cycle;
      owe(D2H_REQ);
      complete_writeback(request.tag);
      return;
    end

    // the page's BiasGrantAck is held back, so the home retries requests to it
    if (device != null && device.retry_before_ack(request)) begin
      answer_retry(request, cycle);
      owe(D2H_REQ);
      return;
    end

    // a request racing a snoop to the same line; rule 8 for a GrantPending snoop
    if (line.snoop_busy || line.snoop_wanted) begin
      if (line.snoop_busy && snoops[line.snoop_id].answered == 1'b0 && snoop_grant_pending.exists(
              line.snoop_id
          ) && snoop_grant_pending[line.snoop_id]) begin
        forced_retries++;
        if (snoop_grant_tag[line.snoop_id] == request.tag) begin
          held_tag_retries++;
        end
        answer_retry(request, cycle);
        owe(D2H_REQ);
        return;
      end
      if (random.percent(retry_percent)) begin
        answer_retry(request, cycle);
        owe(D2H_REQ);
        return;
      end
      deferred_requests++;
      line.deferred.push_back(request);
      return;
    end
    owe(D2H_REQ);
    serve_request(request, cycle);
  endfunction

  local function void clear_grant_slot(bit [BANK_IDX_W+MSHR_IDX_W-1:0] slot);
    line_t address;
    address = grant_slots[slot];
    grant_slots.delete(slot);
    if (lines.exists(
            address
        ) && lines[address].grant_pending &&
            {lines[address].grant_tag.bank, lines[address].grant_tag.index} == slot) begin
      lines[address].grant_pending = 1'b0;
    end
  endfunction

  local function void answer_retry(d2h_req_t request, longint unsigned arrival);
    h2d_rsp_t message;
    retries++;
    message.op = HRSP_RETRY;
    message.with_data = 1'b0;
    message.tag = request.tag;
    push_rsp(message, request.line, response_ready(arrival), 1'b1);
  endfunction

  // fixed latency: the last data beat, or a response without data, is captured by the device
  // exactly latency cycles after the request was captured by the home
  local function longint unsigned response_ready(longint unsigned arrival, bit with_data = 1'b0);
    longint unsigned ready;
    if (fixed_latency) begin
      ready = arrival + latency - (with_data ? 2 : 1);
    end else begin
      ready = cycle + random.range(delay_min[H2D_RSP], delay_max[H2D_RSP]);
    end
    return ready < cycle ? cycle : ready;
  endfunction

  local function void serve_request(d2h_req_t request, longint unsigned arrival);
    sea_home_line line;
    bit with_data;
    mesi_e granted;
    line = entry(request.line);

    if (random.percent(retry_percent)) begin
      answer_retry(request, arrival);
      return;
    end

    // state checks
    if (request.op inside {DREQ_RD_SHARED, DREQ_RD_OWN} && line.device == MESI_M &&
        expect_dirty_writeback) begin
      error($sformatf(
            "%s %s tag %s, but the device holds the line in M and sent no writeback",
            d2h_req_name(
                request.op
            ),
            line_name(
                request.line
            ),
            tag_name(
                request.tag
            )
            ));
    end
    // a prefetch takes GrantE as S, so only M rules out an Upgrade
    if (request.op == DREQ_UPGRADE && line.device == MESI_M) begin
      error($sformatf(
            "Upgrade %s tag %s, but the home granted the device M",
            line_name(
                request.line
            ),
            tag_name(
                request.tag
            )
            ));
    end

    // a read from an agent recorded in M follows an invalidate that dropped the modified copy
    // without a message; it is served from memory as from I, and the dropped writes are lost
    if (request.op inside {DREQ_RD_SHARED, DREQ_RD_OWN} && line.device == MESI_M) begin
      dropped_dirty_requests++;
    end

    // recall from the peer, then grant
    with_data = 1'b1;
    case (request.op)
      DREQ_RD_SHARED: begin
        if (peer != null) begin
          peer.recall(request.line, 1'b0);
        end
        if ((peer == null || peer.state_of(
                request.line
            ) == MESI_I) && random.percent(
                grant_e_percent
            )) begin
          granted = MESI_E;
        end else begin
          granted = MESI_S;
        end
      end
      DREQ_RD_OWN: begin
        if (peer != null) begin
          peer.recall(request.line, 1'b1);
        end
        granted = random.percent(own_grant_e_percent) ? MESI_E : MESI_M;
      end
      default: begin
        if (peer != null) begin
          peer.recall(request.line, 1'b1);
        end
        granted   = MESI_M;
        with_data = line.device == MESI_I;
        if (with_data) begin
          lost_copy_upgrades++;
        end
      end
    endcase
    line.device = granted;
    line.grant_pending = 1'b1;
    line.grant_tag = request.tag;
    line.device_lost_ownership = 1'b0;
    grant_slots[{request.tag.bank, request.tag.index}] = request.line;
    grants[granted==MESI_S?0 : granted==MESI_E?1 : 2]++;
    if (device != null && device.defer_grant(request, arrival, granted, with_data)) begin
      return;
    end
    schedule_grant(request, arrival, granted, with_data);
  endfunction

  // response and data of a decided grant; device memory grants come here after their HostRd
  function void schedule_grant(d2h_req_t request, longint unsigned arrival, mesi_e granted,
                               bit with_data);
    h2d_rsp_t message;
    longint unsigned rsp_ready;
    longint unsigned data_ready;
    rsp_ready = response_ready(arrival, with_data);
    message.op = granted == MESI_S ? HRSP_GRANT_S : granted == MESI_E ? HRSP_GRANT_E : HRSP_GRANT_M;
    message.with_data = with_data;
    message.tag = request.tag;
    if (with_data) begin
      data_grants++;
      if (fixed_latency) begin
        data_ready = rsp_ready;
      end else begin
        data_ready = cycle + random.range(delay_min[H2D_DATA], delay_max[H2D_DATA]);
      end
      push_grant_data(request.tag, request.line, data_ready, fixed_latency ? arrival + latency : 0);
      if (device != null) begin
        device.note_grant(request.tag, request.line);
      end
      if (faults != null) begin
        rsp_ready = faults.before_grant(request, data_ready, rsp_ready);
      end
    end
    push_rsp(message, request.line, rsp_ready, 1'b1);

    // a snoop timed to overtake this grant
    if (peer != null && random.percent(snoop_race_percent)) begin
      race_snoops++;
      peer.race_store(request.line);
    end
  endfunction

  local function void push_rsp(h2d_rsp_t message, line_t line, longint unsigned ready,
                               bit closes_request);
    home_rsp_item_t item;
    item.ready = ready > last_ready[H2D_RSP] ? ready : last_ready[H2D_RSP];
    last_ready[H2D_RSP] = item.ready;
    item.message = message;
    item.line = line;
    item.closes_request = closes_request;
    rsp_queue.push_back(item);
  endfunction

  // random mode may send beat 1 first and may slip beat 0 in ahead of another grant's beat 1
  local function void push_grant_data(link_tag_t tag, line_t line, longint unsigned ready,
                                      longint unsigned target);
    home_data_item_t item;
    line_data_t data;
    bit swap;
    int unsigned beat;
    int unsigned last;
    data = read_memory(line);
    swap = !fixed_latency && random.percent(beat_shuffle_percent);
    for (int order = 0; order < BEATS_PER_LINE; order++) begin
      beat = swap ? 1 - order : order;
      item.ready = ready > last_ready[H2D_DATA] ? ready : last_ready[H2D_DATA];
      last_ready[H2D_DATA] = item.ready;
      item.target = order == BEATS_PER_LINE - 1 ? target : 0;
      item.message.kind = HDATA_GRANT;
      item.message.tag = tag;
      item.message.beat = beat[0];
      item.message.poison = read_poison(line);
      item.message.mask = '1;
      item.message.data = data[beat*BEAT_W+:BEAT_W];
      last = data_queue.size();
      if (order == 0 && last != 0 && !fixed_latency && random.percent(
              beat_shuffle_percent
          ) && data_queue[last-1].message.tag != tag && data_queue[last-1].target == 0 &&
              data_queue[last-1].ready >= item.ready) begin
        interleaved_beats++;
        item.ready = data_queue[last-1].ready;
        data_queue.insert(last - 1, item);
      end else begin
        data_queue.push_back(item);
      end
    end
    if (swap) begin
      swapped_beats++;
    end
  endfunction

  // device data beats

  local function void receive_data(d2h_data_t beat);
    link_tag_t   tag;
    int unsigned id;
    if (!expect_link_up("a data beat")) begin
      return;
    end
    owe(D2H_DATA);
    case (beat.kind)
      DDATA_WRITEBACK: begin
        tag = link_tag_t'(beat.tag);
        if (writebacks.exists(tag) && writebacks[tag].beats[beat.beat]) begin
          error($sformatf("writeback tag %s repeats beat %0d", tag_name(tag), beat.beat));
        end
        writebacks[tag].beats[beat.beat] = 1'b1;
        writebacks[tag].data[beat.beat*BEAT_W+:BEAT_W] = beat.data;
        writebacks[tag].poison |= beat.poison;
        complete_writeback(tag);
      end
      DDATA_HOST_RD: begin
        if (device != null) begin
          device.receive_data(beat);
        end else begin
          error($sformatf("host read data tag 0x%0h, but the home sent no host request", beat.tag));
        end
      end
      DDATA_SNOOP: begin
        id = beat.tag[SNP_ID_W-1:0];
        if (!snoops.exists(id)) begin
          error($sformatf(
                "snoop data beat %0d for snoop id %0d, which is not outstanding", beat.beat, id));
          return;
        end
        if (snoops[id].beats[beat.beat]) begin
          error($sformatf("snoop id %0d repeats data beat %0d", id, beat.beat));
        end
        snoops[id].beats[beat.beat] = 1'b1;
        snoops[id].data[beat.beat*BEAT_W+:BEAT_W] = beat.data;
        snoops[id].poison |= beat.poison;
        if (snoops[id].answered && snoops[id].answer inside {SRSP_S, SRSP_I}) begin
          error($sformatf(
                "snoop id %0d answered %s without data, then sent data",
                id,
                snoop_response_name(
                    snoops[id].answer
                )
                ));
        end
        try_complete_snoop(id);
      end
      default: begin
        error($sformatf(
              "data beat of kind %0d tag 0x%0h, but the home sent no host request",
              beat.kind,
              beat.tag
              ));
      end
    endcase
  endfunction

  local function void complete_writeback(link_tag_t tag);
    home_writeback_t writeback;
    sea_home_line line;
    h2d_rsp_t message;
    writeback = writebacks[tag];
    if (!writeback.header || writeback.beats != 2'b11 ||
        cycle < writeback.arrival + writeback_delay) begin
      return;
    end
    writebacks.delete(tag);
    line = entry(writeback.line);
    if (writeback.owner && state_level(line.device) == 2) begin
      writebacks_owner++;
      write_memory(writeback.line, writeback.data, writeback.poison);
      if (observer != null) begin
        observer.device_writeback(cycle, writeback.line, writeback.data, writeback.poison);
      end
      if (writeback.op == DREQ_DIRTY_EVICT) begin
        line.device = MESI_I;
      end else begin
        line.device = MESI_E;
      end
    end else if (writeback.owner || writeback.stale) begin
      writebacks_stale++;
      if (writeback.op == DREQ_DIRTY_EVICT) begin
        line.device_lost_ownership = 1'b0;
      end
    end else begin
      error($sformatf(
            "%s %s tag %s from a device that is not the owner (home records %s)",
            d2h_req_name(
                writeback.op
            ),
            line_name(
                writeback.line
            ),
            tag_name(
                tag
            ),
            state_name(
                line.device
            )
            ));
    end
    message.op = HRSP_WB_ACK;
    message.with_data = 1'b0;
    message.tag = tag;
    push_rsp(message, writeback.line, response_ready(writeback.arrival), 1'b1);
  endfunction

  // snoops

  local function void receive_snoop_response(d2h_snprsp_t response);
    home_snoop_t  snoop;
    sea_home_line line;
    if (!expect_link_up("a snoop response")) begin
      return;
    end
    owe(D2H_SNPRSP);
    if (!snoops.exists(response.id)) begin
      error($sformatf(
            "%s for snoop id %0d, which is not outstanding",
            snoop_response_name(
                response.op
            ),
            response.id
            ));
      return;
    end
    snoop = snoops[response.id];
    if (snoop.answered) begin
      error($sformatf(
            "second answer %s for snoop id %0d", snoop_response_name(response.op), response.id));
      return;
    end
    if (snoop.op == SNP_INV && response.op inside {SRSP_S, SRSP_S_FWD_M}) begin
      error($sformatf(
            "%s keeps a copy after SnpInv id %0d %s",
            snoop_response_name(
                response.op
            ),
            response.id,
            line_name(
                snoop.line
            )
            ));
    end
    if (response.op inside {SRSP_I_FWD_M, SRSP_S_FWD_M} && state_level(
            snoop.device_at_send
        ) != 2) begin
      error($sformatf(
            "%s forwards modified data for %s, but the home granted only %s",
            snoop_response_name(
                response.op
            ),
            line_name(
                snoop.line
            ),
            state_name(
                snoop.device_at_send
            )
            ));
    end
    if (response.op inside {SRSP_S, SRSP_I} && snoop.beats != 0) begin
      error(
          $sformatf(
          "snoop id %0d answered %s after data beats", response.id, snoop_response_name(response.op)
          ));
    end
    snoops[response.id].answered = 1'b1;
    snoops[response.id].answer = response.op;
    line = entry(snoop.line);
    line.grant_pending = 1'b0;
    try_complete_snoop(response.id);
  endfunction

  local function void try_complete_snoop(int unsigned id);
    home_snoop_t snoop;
    sea_home_line line;
    bit forward;
    snoop = snoops[id];
    if (!snoop.answered) begin
      return;
    end
    forward = snoop.answer inside {SRSP_I_FWD_M, SRSP_S_FWD_M};
    if (forward && snoop.beats != 2'b11) begin
      return;
    end
    snoops.delete(id);
    snoop_grant_pending.delete(id);
    snoop_grant_tag.delete(id);
    line = entry(snoop.line);

    // RspI from an agent granted M: the copy was dropped by an invalidate, and memory stands
    if (snoop.answer == SRSP_I && snoop.device_at_send == MESI_M) begin
      dropped_dirty_snoops++;
    end
    if (forward) begin
      write_memory(snoop.line, snoop.data, snoop.poison);
      if (observer != null) begin
        observer.device_writeback(cycle, snoop.line, snoop.data, snoop.poison);
      end
      if (state_level(line.device) == 2 || line.device_lost_ownership) begin
        line.device_lost_ownership = 1'b1;
      end
    end
    if (snoop.answer inside {SRSP_I, SRSP_I_FWD_M}) begin
      line.device = MESI_I;
    end else if (state_level(line.device) > 1) begin
      line.device = MESI_S;
    end
    line.snoop_busy = 1'b0;
    finish_line(snoop.line);
  endfunction

  // the line is free again: the waiting peer first, then deferred device requests
  function void finish_line(line_t address);
    sea_home_line line;
    d2h_req_t request;
    line = entry(address);
    if (line.peer_waiting) begin
      line.peer_waiting = 1'b0;
      if (peer != null && !(device != null && device.read_for_peer(address, line.peer_exclusive)
          )) begin
        peer.acquired(address, line.peer_exclusive);
      end
    end
    while (line.deferred.size() != 0 && !line.snoop_busy && !line.snoop_wanted) begin
      request = line.deferred.pop_front();
      owe(D2H_REQ);
      serve_request(request, open_tags.exists(request.tag) ? open_tags[request.tag] : cycle);
    end
  endfunction

  // the peer asks for a line; the peer is called back through acquired()
  function void peer_acquire(line_t address, bit exclusive, bit race = 1'b0);
    sea_home_line line;
    if (device != null && device.defer_peer(address, exclusive, race)) begin
      return;
    end
    line = entry(address);
    if (line.peer_waiting) begin
      error($sformatf("peer asks for %s twice", line_name(address)));
      return;
    end
    line.peer_waiting = 1'b1;
    line.peer_exclusive = exclusive;
    line.peer_race = race;
    if (!line.snoop_busy && !line.snoop_wanted) begin
      start_peer(address);
    end
  endfunction

  local function void start_peer(line_t address);
    sea_home_line line;
    bit needed;
    line   = entry(address);
    needed = line.peer_exclusive ? line.device != MESI_I : state_level(line.device) == 2;
    if (fault_grant_peer_over_device && line.device == MESI_M) begin
      needed = 1'b0;
    end
    if (!needed || phase != LINK_UP) begin
      line.snoop_wanted = 1'b0;
      finish_line(address);
      return;
    end
    if (!issue_snoop(address, line.peer_exclusive ? SNP_INV : SNP_SHARED, line.peer_race)) begin
      if (!line.snoop_wanted) begin
        line.snoop_wanted = 1'b1;
        snoop_backlog.push_back(address);
      end
    end
  endfunction

  local function void retry_snoop_backlog();
    int unsigned count;
    line_t address;
    sea_home_line line;
    count = snoop_backlog.size();
    repeat (count) begin
      address = snoop_backlog.pop_front();
      line = entry(address);
      line.snoop_wanted = 1'b0;
      if (line.peer_waiting && !line.snoop_busy) begin
        start_peer(address);
      end
    end
  endfunction

  local function bit issue_snoop(line_t address, h2d_snp_op_e op, bit race);
    sea_home_line line;
    home_snp_item_t item;
    home_snoop_t snoop;
    longint unsigned ready;
    longint unsigned limit;
    int unsigned id;
    bit found;
    for (id = 0; id < (1 << SNP_ID_W); id++) begin
      if (!snoops.exists(id)) begin
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      return 1'b0;
    end
    line = entry(address);
    snoop.line = address;
    snoop.op = op;
    snoop.device_at_send = line.device;
    snoops[id] = snoop;
    line.snoop_busy = 1'b1;
    line.snoop_id = id;

    // a race snoop must leave before the grant's response
    if (race) begin
      limit = cycle;
      foreach (rsp_queue[index]) begin
        if (rsp_queue[index].line == address) begin
          limit = rsp_queue[index].ready;
        end
      end
      ready = limit > cycle ? cycle + random.below(int'(limit - cycle)) : cycle;
    end else if (fixed_latency) begin
      ready = cycle + snoop_delay;
    end else begin
      ready = cycle + random.range(delay_min[H2D_SNP], delay_max[H2D_SNP]);
    end
    item.ready = ready > last_ready[H2D_SNP] ? ready : last_ready[H2D_SNP];
    last_ready[H2D_SNP] = item.ready;
    item.message.op = op;
    item.message.id = SNP_ID_W'(id);
    item.message.line = address;

    // a slow snoop channel: GrantPending is decided as the snoop is generated, not as it leaves
    item.decided = grant_pending_at_issue;
    if (item.decided) begin
      item.message = mark_grant_pending(item.message);
    end
    snp_queue.push_back(item);
    snoops_sent++;
    return 1'b1;
  endfunction

  // link reset

  local function void link_reset();
    line_t waiting[$];
    link_resets++;
    link_reset_cycle = cycle;
    phase = LINK_RESETTING;
    rsp_queue.delete();
    snp_queue.delete();
    data_queue.delete();
    snoops.delete();
    snoop_grant_pending.delete();
    snoop_grant_tag.delete();
    writebacks.delete();
    open_tags.delete();
    snoop_backlog.delete();
    foreach (lines[address]) begin
      if (state_level(lines[address].device) == 2) begin
        poisoned_lines++;
        write_memory(address, read_memory(address), 1'b1);
        if (observer != null) begin
          observer.device_writeback(cycle, address, read_memory(address), 1'b1);
        end
      end
      lines[address].device = MESI_I;
      lines[address].grant_pending = 1'b0;
      lines[address].device_lost_ownership = 1'b0;
      lines[address].snoop_busy = 1'b0;
      lines[address].snoop_wanted = 1'b0;
      lines[address].open_requests = 0;
      lines[address].deferred.delete();
      if (lines[address].peer_waiting) begin
        waiting.push_back(address);
      end
    end
    grant_slots.delete();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      d2h_owed[channel].delete();
      d2h_initial[channel] = 0;
      h2d_credits[channel] = 0;
      last_ready[channel]  = cycle;
    end
    if (device != null) begin
      device.link_reset();
    end
    foreach (waiting[index]) begin
      finish_line(waiting[index]);
    end
  endfunction

  // drive one cycle of the link; call after receive() and the peer's step
  function void transmit();
    bit [CHANNELS-1:0] pulse;
    h2d_rsp_t rsp;
    h2d_snp_t snp;
    h2d_data_t data;
    bit rsp_valid;
    bit snp_valid;
    bit data_valid;
    h2d_req_t request;
    bit request_valid;
    bit host_request_allowed;
    longint unsigned lateness;

    // credit returns, starved at random; SNPRSP and DATA credits go back within the limit
    for (int channel = 0; channel < CHANNELS; channel++) begin
      bit forced;
      if (starve_left[channel] != 0) begin
        starve_left[channel]--;
      end else if (random.percent(starve_percent[channel])) begin
        starve_left[channel] = random.range(1, starve_max_cycles);
      end
      forced = channel inside {D2H_SNPRSP, D2H_DATA} && d2h_owed[channel].size() != 0 &&
          cycle + 2 >= d2h_owed[channel][0] + credit_return_limit;
      if (d2h_owed[channel].size() != 0 &&
          ((starve_left[channel] == 0 && cycle >= d2h_owed[channel][0] + credit_delay[channel]) ||
           forced)) begin
        pulse[channel] = 1'b1;
        void'(d2h_owed[channel].pop_front());
      end else if (d2h_initial[channel] != 0 && starve_left[channel] == 0) begin
        pulse[channel] = 1'b1;
        d2h_initial[channel]--;
      end
    end

    // link reset ack, then the device's initial credits from the next cycle
    host_request_allowed = phase == LINK_UP;
    if (phase == LINK_RESETTING && cycle >= link_reset_cycle + link_reset_ack_delay) begin
      rsp.op = HRSP_LINK_RESET_ACK;
      rsp.with_data = 1'b0;
      rsp.tag = '0;
      rsp_valid = 1'b1;
      phase = LINK_UP;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        h2d_credits[channel] = H2D_INITIAL_CREDITS[channel];
        d2h_initial[channel] = D2H_INITIAL_CREDITS[channel];
      end
    end else if (phase == LINK_UP) begin
      if (rsp_queue.size() != 0 && rsp_queue[0].ready <= cycle && h2d_credits[H2D_RSP] != 0) begin
        rsp = rsp_queue[0].message;
        rsp_valid = 1'b1;
        h2d_credits[H2D_RSP]--;
        if (rsp_queue[0].closes_request) begin
          close_request(rsp_queue[0].line, rsp.tag);
        end
        void'(rsp_queue.pop_front());
      end
      if (!snoop_hold && snp_queue.size() != 0 && snp_queue[0].ready <= cycle &&
          h2d_credits[H2D_SNP] != 0) begin
        snp = snp_queue[0].decided ? snp_queue[0].message :
            mark_grant_pending(snp_queue[0].message);
        void'(snp_queue.pop_front());
        snp_valid = 1'b1;
        h2d_credits[H2D_SNP]--;
      end
      if (data_queue.size() != 0 && data_queue[0].ready <= cycle &&
          h2d_credits[H2D_DATA] != 0) begin
        if (fixed_latency && data_queue[0].target != 0 && cycle + 1 > data_queue[0].target) begin
          lateness = cycle + 1 - data_queue[0].target;
          late_grants++;
          if (lateness > grant_lateness_max) begin
            grant_lateness_max = lateness;
          end
        end
        data = data_queue.pop_front().message;
        data_valid = 1'b1;
        h2d_credits[H2D_DATA]--;
      end
    end

    // drive
    vif.h2d_rsp_valid <= rsp_valid;
    vif.h2d_rsp_opcode <= rsp.op;
    vif.h2d_rsp_with_data <= rsp.with_data;
    vif.h2d_rsp_tag <= rsp.tag;
    vif.h2d_snp_valid <= snp_valid;
    vif.h2d_snp_opcode <= snp.op;
    vif.h2d_snp_id <= snp.id;
    vif.h2d_snp_grant_pending <= snp.grant_pending;
    vif.h2d_snp_grant_tag <= snp.grant_tag;
    vif.h2d_snp_line <= snp.line;
    vif.h2d_data_valid <= data_valid;
    vif.h2d_data_kind <= data.kind;
    vif.h2d_data_tag <= data.tag;
    vif.h2d_data_beat <= data.beat;
    vif.h2d_data_poison <= data.poison;
    vif.h2d_data_mask <= data.mask;
    vif.h2d_data_data <= data.data;
    if (device != null && host_request_allowed && device.next_request(request)) begin
      request_valid = 1'b1;
    end
    vif.h2d_req_valid <= request_valid;
    vif.h2d_req_opcode <= request.op;
    vif.h2d_req_tag <= request.tag;
    vif.h2d_req_line <= request.line;
    vif.d2h_req_credit <= pulse[D2H_REQ];
    vif.d2h_snprsp_credit <= pulse[D2H_SNPRSP];
    vif.d2h_data_credit <= pulse[D2H_DATA];
    vif.d2h_rsp_credit <= pulse[D2H_RSP];
  endfunction

  // grant pending is decided as the snoop leaves, or as it is generated on a slow channel
  local function h2d_snp_t mark_grant_pending(h2d_snp_t snp);
    sea_home_line line;
    line = entry(snp.line);
    snp.grant_pending = line.grant_pending;
    snp.grant_tag = line.grant_pending ? line.grant_tag : '0;
    snoop_grant_pending[snp.id] = snp.grant_pending;
    snoop_grant_tag[snp.id] = snp.grant_tag;
    if (snp.grant_pending) begin
      snoops_grant_pending++;
    end
    return snp;
  endfunction

  local function void close_request(line_t address, link_tag_t tag);
    if (open_tags.exists(tag)) begin
      open_tags.delete(tag);
    end
    if (lines.exists(address) && lines[address].open_requests != 0) begin
      lines[address].open_requests--;
    end
  endfunction

  // a response that closes no request of the home's, for the faulty home mode
  function void push_stray_rsp(h2d_rsp_t message, longint unsigned ready);
    push_rsp(message, '0, ready, 1'b0);
  endfunction

  // a snoop the home's rules do not call for, answered and closed as any other
  function bit push_stray_snoop(line_t address, h2d_snp_op_e op);
    return issue_snoop(address, op, 1'b0);
  endfunction

  // device memory: BiasGrant and the data beats of a HostWr
  function void send_bias_grant(line_t line);
    h2d_rsp_t message;
    message.op = HRSP_BIAS_GRANT;
    message.with_data = 1'b0;
    message.tag = '1;
    push_rsp(message, line, cycle, 1'b0);
  endfunction

  function void push_host_write(int unsigned tag, line_data_t data, bit [63:0] mask, bit poison);
    home_data_item_t item;
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      item.ready = cycle > last_ready[H2D_DATA] ? cycle : last_ready[H2D_DATA];
      last_ready[H2D_DATA] = item.ready;
      item.target = 0;
      item.message.kind = HDATA_HOST_WR;
      item.message.tag = LINK_TAG_W'(tag);
      item.message.beat = beat[0];
      item.message.poison = poison;
      item.message.mask = mask[beat*32+:32];
      item.message.data = data[beat*BEAT_W+:BEAT_W];
      data_queue.push_back(item);
    end
  endfunction

  // drive idle outputs before the first clock edge
  function void drive_idle();
    vif.h2d_rsp_valid <= 1'b0;
    vif.h2d_snp_valid <= 1'b0;
    vif.h2d_data_valid <= 1'b0;
    vif.h2d_req_valid <= 1'b0;
    vif.d2h_req_credit <= 1'b0;
    vif.d2h_snprsp_credit <= 1'b0;
    vif.d2h_data_credit <= 1'b0;
    vif.d2h_rsp_credit <= 1'b0;
  endfunction

  local function void watchdog();
    foreach (open_tags[tag]) begin
      if (cycle - open_tags[tag] > request_watchdog && !watchdog_reported.exists(tag)) begin
        watchdog_reported[tag] = open_tags[tag];
        error($sformatf("request tag %s open since cycle %0d", tag_name(tag), open_tags[tag]));
      end
    end
  endfunction

  // nothing of the device's may be left unanswered at the end of a test
  function void drain_check();
    void'(sea_tb_report::check(
        open_tags.size() == 0,
        name,
        $sformatf(
            "%0d device requests unanswered at the end", open_tags.size())
    ));
    void'(sea_tb_report::check(
        snoops.size() == 0, name, $sformatf("%0d snoops unanswered at the end", snoops.size())
    ));
    void'(sea_tb_report::check(
        writebacks.size() == 0,
        name,
        $sformatf(
            "%0d writebacks incomplete at the end", writebacks.size())
    ));
  endfunction

  function bit idle();
    return (device == null || !device.busy()) && open_tags.size() == 0 && snoops.size() == 0 && writebacks.size() == 0 &&
        rsp_queue.size() == 0 && snp_queue.size() == 0 && data_queue.size() == 0;
  endfunction

  function string statistics();
    return $sformatf(
        {
          "link resets %0d, grants S %0d E %0d M %0d (%0d with data, %0d upgrades ",
          "after a lost copy), retries %0d (%0d forced, %0d to the held tag), deferred %0d, ",
          "writebacks %0d ",
          "(%0d from a former owner), snoops %0d (%0d grant pending, %0d raced), ",
          "poisoned %0d, late grants %0d (max %0d cycles), beats swapped %0d ",
          "interleaved %0d"
        },
        link_resets,
        grants[0],
        grants[1],
        grants[2],
        data_grants,
        lost_copy_upgrades,
        retries,
        forced_retries,
        held_tag_retries,
        deferred_requests,
        writebacks_owner,
        writebacks_stale,
        snoops_sent,
        snoops_grant_pending,
        race_snoops,
        poisoned_lines,
        late_grants,
        grant_lateness_max,
        swapped_beats,
        interleaved_beats
    );
  endfunction

endclass
