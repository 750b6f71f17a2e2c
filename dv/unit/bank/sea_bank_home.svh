typedef class sea_bank_snooper;

typedef struct {
  d2h_req_op_e op;
  link_tag_t   tag;
  line_addr_t  line;
  logic        poison;
  line_data_t  data;
  bit          may_evict;
  longint      cycle;
  longint      due;
} link_request_t;

typedef struct {
  longint   due;
  h2d_rsp_t rsp;
} rsp_item_t;

typedef struct {
  longint            due;
  link_tag_t         tag;
  logic              beat;
  logic              poison;
  logic [BEAT_W-1:0] data;
} beat_item_t;

typedef struct {
  h2d_rsp_t   rsp;
  line_addr_t line;
  longint     cycle;
} delivery_t;

typedef enum int {
  CHOICE_AUTO,
  CHOICE_S,
  CHOICE_E,
  CHOICE_M,
  CHOICE_RETRY
} grant_choice_e;

// home agent and link checker
class sea_bank_home;
  virtual sea_lreq_if lreq_vif;
  virtual sea_lrsp_if lrsp_vif;
  // a writeback is sent once its header and both data beats are in, in either order
  virtual sea_ldata_if wb_vif;
  link_request_t wb_headers[int unsigned];
  line_data_t wb_data[int unsigned];
  logic [1:0] wb_seen[int unsigned];
  logic [1:0] wb_poison[int unsigned];
  sea_bank_settings settings;
  sea_bank_model model;
  sea_bank_snooper snooper;
  longint now;

  // policy
  int unsigned ready_percent;
  int unsigned retry_percent;
  int unsigned grant_delay_min;
  int unsigned grant_delay_max;
  int unsigned beat_spread;
  int unsigned ack_delay_min;
  int unsigned ack_delay_max;
  int unsigned request_latency_min;
  int unsigned request_latency_max;
  int unsigned shared_percent;
  int unsigned modified_percent;
  int unsigned defer_retry_percent;
  bit hold_all;
  bit hold_line[line_addr_t];
  bit hold_ack[line_addr_t];
  grant_choice_e forced[line_addr_t][$];
  int unsigned forced_delay[line_addr_t];

  // home state
  line_data_t memory[line_addr_t];
  bit memory_poison[line_addr_t];
  bit poison_next_grant[line_addr_t];
  mesi_e directory[line_addr_t];
  bit gp_valid[line_addr_t];
  link_tag_t gp_tag[line_addr_t];

  // device side
  mesi_e tracker[line_addr_t];
  bit upgrade_ok[line_addr_t];
  bit may_evict[line_addr_t];
  bit line_busy[line_addr_t];
  link_request_t mshr_request[int unsigned];
  bit mshr_busy[MAX_MSHRS];
  bit mshr_waiting[MAX_MSHRS];
  bit retried[MAX_MSHRS];
  int last_gen[int unsigned];
  int unsigned parts_left[int unsigned];
  longint released[int unsigned];
  bit victim_busy[VICTIMS_PER_BANK];
  link_request_t victim_request[int unsigned];
  int unsigned retries_in_row[int unsigned];

  // presentation snapshot
  bit presenting;
  bit present_upgrade_ok;
  bit present_may_evict;

  // queues and logs
  link_request_t arrivals[$];
  link_request_t parked[$];
  link_request_t parked_acks[$];
  rsp_item_t rsp_queue[$];
  beat_item_t beat_queue[$];
  link_request_t sent[$];
  delivery_t delivered[$];
  longint last_activity;

  // messages that answer nothing, driven in cycles that carry no message of the home's own
  h2d_rsp_t stray_rsps[$];
  beat_item_t stray_beats[$];
  int unsigned strays_driven;

  // faulty home: answers a request the bank offers before the link has taken it, once per
  // offer, with the response chosen here or WbAck for a writeback
  bit fault_early;
  h2d_rsp_op_e fault_early_op;
  bit fault_early_with_data;
  bit fault_early_answered[int unsigned];
  link_tag_t fault_early_tags[$];

  function new(virtual sea_lreq_if lreq_vif, virtual sea_lrsp_if lrsp_vif,
               sea_bank_settings settings, sea_bank_model model);
    this.lreq_vif = lreq_vif;
    this.lrsp_vif = lrsp_vif;
    this.settings = settings;
    this.model = model;
    ready_percent = 100;
    retry_percent = 0;
    grant_delay_min = 2;
    grant_delay_max = 8;
    beat_spread = 3;
    ack_delay_min = 2;
    ack_delay_max = 8;
    request_latency_min = 0;
    request_latency_max = 0;
    shared_percent = 50;
    modified_percent = 50;
    defer_retry_percent = 0;
  endfunction

  function line_data_t memory_of(line_addr_t line);
    if (!memory.exists(line)) begin
      memory[line] = model.initial_image(line);
      memory_poison[line] = 1'b0;
    end
    return memory[line];
  endfunction

  function bit poisoned(line_addr_t line);
    void'(memory_of(line));
    return memory_poison[line];
  endfunction

  function mesi_e directory_of(line_addr_t line);
    return directory.exists(line) ? directory[line] : MESI_I;
  endfunction

  function bit busy(line_addr_t line);
    return line_busy.exists(line) && line_busy[line];
  endfunction

  // the bank's view: a sent request that has had no grant or Retry yet
  function bit tag_waiting(link_tag_t tag, line_addr_t line);
    int unsigned index;
    index = tag.index;
    return !tag.victim && mshr_waiting[index] && mshr_request[index].tag == tag &&
        mshr_request[index].line == line;
  endfunction

  function bit released_at(link_tag_t tag, output longint cycle);
    if (released.exists(int'(tag))) begin
      cycle = released[int'(tag)];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // requests
  function void on_send(link_request_t request);
    if (model.trace) begin
      $display("TRACE %0d link op %0d tag %h line %h poison %0d data %h", now, request.op,
               request.tag, request.line, request.poison, request.data);
    end
    sent.push_back(request);
    last_activity = now;
    case (request.op)
      DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE: check_mshr_request(request);
      DREQ_DIRTY_EVICT, DREQ_WB_CLEAN: check_writeback(request);
      default: begin
        sea_bank_log::error($sformatf("bank sent link request opcode %0d", request.op));
        return;
      end
    endcase
    request.due = now + $urandom_range(request_latency_max, request_latency_min);
    arrivals.push_back(request);
  endfunction

  function void check_mshr_request(link_request_t request);
    int unsigned index;
    link_tag_t   tag;
    tag   = request.tag;
    index = tag.index;
    if (tag.victim || tag.bank != settings.bank_index[BANK_IDX_W-1:0] ||
        index >= settings.mshrs_per_bank) begin
      sea_bank_log::error(
          $sformatf("request tag %h is not an MSHR tag of bank %0d", tag, settings.bank_index));
      return;
    end
    if (retried[index]) begin
      if (mshr_request[index].tag != tag || mshr_request[index].line != request.line ||
          mshr_request[index].op != request.op) begin
        sea_bank_log::error($sformatf(
                            "re-issue after Retry: op %0d tag %h line %h, first sent op %0d tag %h line %h",
                            request.op,
                            tag,
                            request.line,
                            mshr_request[index].op,
                            mshr_request[index].tag,
                            mshr_request[index].line
                            ));
      end
      retried[index] = 1'b0;
    end else begin
      if (mshr_busy[index]) begin
        sea_bank_log::error($sformatf(
                            "MSHR %0d sent a new request (line %h) while its request for line %h is outstanding",
                            index,
                            request.line,
                            mshr_request[index].line
                            ));
      end
      if (last_gen.exists(index)) begin
        if (tag.gen != MSHR_GEN_W'(last_gen[index] + 1)) begin
          sea_bank_log::error(
              $sformatf(
              "MSHR %0d allocated with gen %0d after gen %0d", index, tag.gen, last_gen[index]));
        end
      end else if (tag.gen > 1) begin
        sea_bank_log::error($sformatf("first allocation of MSHR %0d has gen %0d", index, tag.gen));
      end
      last_gen[index] = tag.gen;
      if (busy(request.line)) begin
        sea_bank_log::error($sformatf(
                            "second link request for line %h (op %0d) while one is outstanding",
                            request.line,
                            request.op
                            ));
      end
      line_busy[request.line] = 1'b1;
      retries_in_row[index]   = 0;
      if (request.op == DREQ_UPGRADE) begin
        if (!present_upgrade_ok) begin
          sea_bank_log::error($sformatf(
                              "Upgrade for line %h, which the bank does not hold S", request.line));
        end
      end else if (memory_stale(request.line)) begin
        sea_bank_log::error(
            $sformatf("miss request for line %h while the bank holds newer data of it", request.line
            ));
      end
    end
    mshr_busy[index] = 1'b1;
    mshr_waiting[index] = 1'b1;
    mshr_request[index] = request;
    released.delete(int'(tag));
  endfunction

  // an unanswered snoop of the line may still carry its data
  function bit memory_stale(line_addr_t line);
    if (poisoned(line) || snooper.busy_line(line)) begin
      return 1'b0;
    end
    return !model.is_candidate(line, memory_of(line));
  endfunction

  function void check_writeback(link_request_t request);
    int unsigned index;
    link_tag_t   tag;
    tag   = request.tag;
    index = tag.index;
    if (!tag.victim || tag.bank != settings.bank_index[BANK_IDX_W-1:0] ||
        index >= VICTIMS_PER_BANK || tag.gen != 0) begin
      sea_bank_log::error(
          $sformatf("writeback tag %h is not a victim tag of bank %0d", tag, settings.bank_index));
      return;
    end
    if (victim_busy[index]) begin
      sea_bank_log::error($sformatf("victim %0d reused before its WbAck", index));
    end
    if (busy(request.line)) begin
      sea_bank_log::error(
          $sformatf("writeback of line %h while a request for it is outstanding", request.line));
    end
    if (!request.may_evict) begin
      sea_bank_log::error($sformatf(
                          "writeback op %0d of line %h, which the bank was not granted E or M",
                          request.op,
                          request.line
                          ));
    end
    if (request.op == DREQ_DIRTY_EVICT) begin
      may_evict[request.line] = 1'b0;
      tracker[request.line]   = MESI_I;
    end else begin
      tracker[request.line] = MESI_E;
    end
    victim_busy[index] = 1'b1;
    victim_request[index] = request;
    line_busy[request.line] = 1'b1;
  endfunction

  // arrival at the home
  function void on_arrival(link_request_t request);
    clear_pending_flags(request);
    if (request.op == DREQ_DIRTY_EVICT || request.op == DREQ_WB_CLEAN) begin
      if (directory_of(request.line) inside {MESI_E, MESI_M}) begin
        if (!request.poison && !model.is_candidate(request.line, request.data)) begin
          sea_bank_log::error($sformatf(
                              "writeback of line %h carries data it never held", request.line));
        end
        memory[request.line] = request.data;
        memory_poison[request.line] = request.poison;
        directory[request.line] = (request.op == DREQ_DIRTY_EVICT) ? MESI_I : MESI_E;
      end
      if (hold_ack.exists(request.line) && hold_ack[request.line]) begin
        parked_acks.push_back(request);
      end else begin
        send_ack(request);
      end
    end else begin
      parked.push_back(request);
    end
  endfunction

  function void clear_pending_flags(link_request_t request);
    line_addr_t lines[$];
    gp_valid[request.line] = 1'b0;
    if (!request.tag.victim) begin
      foreach (gp_valid[line]) begin
        if (gp_valid[line] && gp_tag[line].bank == request.tag.bank &&
            gp_tag[line].index == request.tag.index) begin
          lines.push_back(line);
        end
      end
      foreach (lines[i]) begin
        gp_valid[lines[i]] = 1'b0;
      end
    end
  endfunction

  function void send_ack(link_request_t request);
    rsp_item_t item;
    item.due = now + $urandom_range(ack_delay_max, ack_delay_min);
    item.rsp.op = HRSP_WB_ACK;
    item.rsp.with_data = 1'b0;
    item.rsp.tag = request.tag;
    rsp_queue.push_back(item);
  endfunction

  function void release_acks(line_addr_t line);
    link_request_t keep[$];
    hold_ack[line] = 1'b0;
    foreach (parked_acks[i]) begin
      if (parked_acks[i].line == line) begin
        send_ack(parked_acks[i]);
      end else begin
        keep.push_back(parked_acks[i]);
      end
    end
    parked_acks = keep;
  endfunction

  function bit held(line_addr_t line);
    return hold_all || (hold_line.exists(line) && hold_line[line]);
  endfunction

  function void process_parked();
    link_request_t keep[$];
    foreach (parked[i]) begin
      link_request_t request;
      request = parked[i];
      if (held(request.line)) begin
        keep.push_back(request);
      end else if (snooper.busy_line(request.line)) begin
        // a request that meets an unanswered snoop waits for the answer or is refused
        if ($urandom_range(99) < defer_retry_percent) begin
          decide(request, CHOICE_RETRY);
        end else begin
          keep.push_back(request);
        end
      end else begin
        decide(request, CHOICE_AUTO);
      end
    end
    parked = keep;
  endfunction

  function void decide(link_request_t request, grant_choice_e choice);
    int unsigned index;
    index = request.tag.index;
    if (choice == CHOICE_AUTO && forced.exists(
            request.line
        ) && forced[request.line].size() > 0) begin
      choice = forced[request.line].pop_front();
    end
    if (choice == CHOICE_AUTO && retries_in_row[index] < 3 && $urandom_range(
            99
        ) < retry_percent) begin
      choice = CHOICE_RETRY;
    end
    if (choice == CHOICE_RETRY) begin
      rsp_item_t item;
      retries_in_row[index]++;
      item.due = now + delay_for(request.line);
      item.rsp.op = HRSP_RETRY;
      item.rsp.with_data = 1'b0;
      item.rsp.tag = request.tag;
      rsp_queue.push_back(item);
      return;
    end
    grant(request, choice);
  endfunction

  function int unsigned delay_for(line_addr_t line);
    if (forced_delay.exists(line)) begin
      return forced_delay[line];
    end
    return $urandom_range(grant_delay_max, grant_delay_min);
  endfunction

  function void grant(link_request_t request, grant_choice_e choice);
    rsp_item_t item;
    mesi_e state;
    bit with_data;
    line_data_t data;
    int unsigned index;
    index = request.tag.index;
    case (request.op)
      DREQ_RD_SHARED: begin
        if (choice == CHOICE_AUTO) begin
          choice = ($urandom_range(99) < shared_percent) ? CHOICE_S : CHOICE_E;
        end
        if (choice == CHOICE_M) begin
          choice = CHOICE_E;
        end
        with_data = 1'b1;
      end
      DREQ_RD_OWN: begin
        if (choice == CHOICE_AUTO || choice == CHOICE_S) begin
          choice = ($urandom_range(99) < modified_percent) ? CHOICE_M : CHOICE_E;
        end
        with_data = 1'b1;
      end
      default: begin
        choice = CHOICE_M;
        with_data = directory_of(request.line) != MESI_S;
      end
    endcase
    state = (choice == CHOICE_S) ? MESI_S : (choice == CHOICE_E) ? MESI_E : MESI_M;
    directory[request.line] = state;
    gp_valid[request.line] = 1'b1;
    gp_tag[request.line] = request.tag;
    item.due = now + delay_for(request.line);
    item.rsp.op = (state == MESI_S) ? HRSP_GRANT_S : (state == MESI_E) ? HRSP_GRANT_E : HRSP_GRANT_M;
    item.rsp.with_data = with_data;
    item.rsp.tag = request.tag;
    rsp_queue.push_back(item);
    parts_left[index] = with_data ? 3 : 1;
    if (with_data) begin
      bit   first_beat;
      logic poison;
      data   = memory_of(request.line);
      poison = memory_poison[request.line];
      if (poison_next_grant.exists(request.line) && poison_next_grant[request.line]) begin
        poison = 1'b1;
        poison_next_grant[request.line] = 1'b0;
      end
      first_beat = $urandom_range(1);
      for (int b = 0; b < 2; b++) begin
        beat_item_t beat;
        longint offset;
        offset   = longint'($urandom_range(2 * beat_spread)) - longint'(beat_spread);
        beat.due = item.due + offset;
        if (beat.due <= now) begin
          beat.due = now + 1;
        end
        beat.tag = request.tag;
        beat.beat = (b == 0) ? first_beat : !first_beat;
        beat.poison = poison;
        beat.data = beat.beat ? data[BEAT_W+:BEAT_W] : data[0+:BEAT_W];
        beat_queue.push_back(beat);
      end
    end
  endfunction

  // delivery bookkeeping, in the cycle the bank sees the message
  function void on_rsp_delivered(h2d_rsp_t rsp);
    delivery_t   entry;
    int unsigned index;
    if (model.trace) begin
      $display("TRACE %0d deliver op %0d with_data %0d tag %h", now, rsp.op, rsp.with_data,
               rsp.tag);
    end
    entry.rsp = rsp;
    entry.cycle = now;
    index = rsp.tag.index;
    last_activity = now;
    if (rsp.op == HRSP_WB_ACK) begin
      entry.line = victim_request[index].line;
      victim_busy[index] = 1'b0;
      line_busy[entry.line] = 1'b0;
    end else begin
      entry.line = mshr_request[index].line;
      mshr_waiting[index] = 1'b0;
      if (rsp.op == HRSP_RETRY) begin
        retried[index] = 1'b1;
        released[int'(rsp.tag)] = now;
      end else begin
        mesi_e state;
        state = (rsp.op == HRSP_GRANT_S) ? MESI_S : (rsp.op == HRSP_GRANT_E) ? MESI_E : MESI_M;
        tracker[entry.line] = state;
        // a prefetch or probe takes an E grant to RdShared as S, and may upgrade it
        upgrade_ok[entry.line] = state == MESI_S
                                 || (state == MESI_E && mshr_request[index].op == DREQ_RD_SHARED);
        may_evict[entry.line] = state != MESI_S;
        part_delivered(index);
      end
    end
    delivered.push_back(entry);
  endfunction

  function void part_delivered(int unsigned index);
    parts_left[index]--;
    if (parts_left[index] == 0) begin
      mshr_busy[index] = 1'b0;
      line_busy[mshr_request[index].line] = 1'b0;
      released[int'(mshr_request[index].tag)] = now;
    end
  endfunction

  // snoop answers reach the home at once
  function void on_snoop_answer(line_addr_t line, h2d_snp_op_e op, d2h_snprsp_op_e answer);
    gp_valid[line] = 1'b0;
    if (op == SNP_INV || answer inside {SRSP_I, SRSP_I_FWD_M}) begin
      directory[line] = MESI_I;
      tracker[line]   = MESI_I;
    end else begin
      directory[line] = MESI_S;
      tracker[line] = MESI_S;
      upgrade_ok[line] = 1'b1;
    end
  endfunction

  function int pick_due_rsp();
    int found;
    found = -1;
    foreach (rsp_queue[i]) begin
      if (rsp_queue[i].due <= now && (found < 0 || rsp_queue[i].due < rsp_queue[found].due)) begin
        found = i;
      end
    end
    return found;
  endfunction

  function int pick_due_beat();
    int found;
    found = -1;
    foreach (beat_queue[i]) begin
      if (beat_queue[i].due <= now && (found < 0 || beat_queue[i].due < beat_queue[found].due)) begin
        found = i;
      end
    end
    return found;
  endfunction

  function void drive();
    int rsp_index;
    int beat_index;
    link_request_t due_now[$];
    link_request_t later[$];
    foreach (arrivals[i]) begin
      if (arrivals[i].due <= now) begin
        due_now.push_back(arrivals[i]);
      end else begin
        later.push_back(arrivals[i]);
      end
    end
    arrivals = later;
    foreach (due_now[i]) begin
      on_arrival(due_now[i]);
    end
    process_parked();

    lreq_vif.ready = $urandom_range(99) < ready_percent;
    wb_vif.ready = $urandom_range(99) < ready_percent;
    rsp_index = pick_due_rsp();
    beat_index = pick_due_beat();
    lrsp_vif.rsp_valid = rsp_index >= 0;
    lrsp_vif.rsp = '0;
    if (rsp_index >= 0) begin
      lrsp_vif.rsp = rsp_queue[rsp_index].rsp;
      on_rsp_delivered(rsp_queue[rsp_index].rsp);
      rsp_queue.delete(rsp_index);
    end else if (stray_rsps.size() != 0) begin
      lrsp_vif.rsp_valid = 1'b1;
      lrsp_vif.rsp = stray_rsps.pop_front();
      strays_driven++;
    end
    lrsp_vif.data_valid = beat_index >= 0;
    lrsp_vif.data_tag = '0;
    lrsp_vif.data_beat = 1'b0;
    lrsp_vif.data_poison = 1'b0;
    lrsp_vif.data = '0;
    if (beat_index < 0 && stray_beats.size() != 0) begin
      beat_item_t beat;
      beat = stray_beats.pop_front();
      lrsp_vif.data_valid = 1'b1;
      lrsp_vif.data_tag = beat.tag;
      lrsp_vif.data_beat = beat.beat;
      lrsp_vif.data_poison = beat.poison;
      lrsp_vif.data = beat.data;
      strays_driven++;
    end
    if (beat_index >= 0) begin
      beat_item_t beat;
      beat = beat_queue[beat_index];
      if (model.trace) begin
        $display("TRACE %0d beat %0d tag %h poison %0d", now, beat.beat, beat.tag, beat.poison);
      end
      lrsp_vif.data_tag = beat.tag;
      lrsp_vif.data_beat = beat.beat;
      lrsp_vif.data_poison = beat.poison;
      lrsp_vif.data = beat.data;
      beat_queue.delete(beat_index);
      last_activity = now;
      part_delivered(beat.tag.index);
    end
  endfunction

  function void sample ();
    if (fault_early && lreq_vif.valid && !lreq_vif.ready
        && !fault_early_answered.exists(int'(lreq_vif.req.tag))) begin
      h2d_rsp_t rsp;
      rsp.op = lreq_vif.req.tag.victim ? HRSP_WB_ACK : fault_early_op;
      rsp.with_data = !lreq_vif.req.tag.victim && fault_early_with_data;
      rsp.tag = lreq_vif.req.tag;
      stray_rsps.push_back(rsp);
      fault_early_answered[int'(lreq_vif.req.tag)] = 1'b1;
      fault_early_tags.push_back(lreq_vif.req.tag);
    end
    if (lreq_vif.valid && !presenting) begin
      presenting = 1'b1;
      present_upgrade_ok = upgrade_ok.exists(lreq_vif.req.line) && upgrade_ok[lreq_vif.req.line];
      present_may_evict = may_evict.exists(lreq_vif.req.line) && may_evict[lreq_vif.req.line];
    end
    if (lreq_vif.valid && lreq_vif.ready) begin
      link_request_t request;
      request.op = lreq_vif.req.op;
      request.tag = lreq_vif.req.tag;
      request.line = lreq_vif.req.line;
      request.poison = 1'b0;
      request.data = '0;
      request.may_evict = present_may_evict;
      request.cycle = now;
      presenting = 1'b0;
      if (request.op == DREQ_DIRTY_EVICT || request.op == DREQ_WB_CLEAN) begin
        if (wb_headers.exists(int'(request.tag))) begin
          sea_bank_log::error($sformatf("writeback tag %h sent again before its data", request.tag
                              ));
        end
        wb_headers[int'(request.tag)] = request;
        writeback_complete(int'(request.tag));
      end else begin
        on_send(request);
      end
    end
    if (wb_vif.valid && wb_vif.ready) begin
      take_wb_beat(wb_vif.beat);
    end
  endfunction

  function void take_wb_beat(d2h_data_t beat);
    int unsigned tag;
    link_tag_t   link_tag;
    tag = int'(beat.tag);
    link_tag = beat.tag;
    if (beat.kind != DDATA_WRITEBACK || !link_tag.victim) begin
      sea_bank_log::error($sformatf("writeback beat of kind %0d tag %h", beat.kind, beat.tag));
    end
    if (!wb_seen.exists(tag)) begin
      wb_seen[tag]   = 2'b00;
      wb_poison[tag] = 2'b00;
      wb_data[tag]   = '0;
    end
    if (wb_seen[tag][beat.beat]) begin
      sea_bank_log::error($sformatf("writeback tag %h: beat %0d sent twice", tag, beat.beat));
    end
    wb_seen[tag][beat.beat] = 1'b1;
    wb_poison[tag][beat.beat] = beat.poison;
    wb_data[tag][beat.beat*BEAT_W+:BEAT_W] = beat.data;
    writeback_complete(tag);
  endfunction

  function void writeback_complete(int unsigned tag);
    link_request_t request;
    if (!wb_headers.exists(tag) || !wb_seen.exists(tag) || wb_seen[tag] != 2'b11) begin
      return;
    end
    if (wb_poison[tag][0] != wb_poison[tag][1]) begin
      sea_bank_log::error($sformatf("writeback tag %h: beats disagree on poison", tag));
    end
    request = wb_headers[tag];
    request.data = wb_data[tag];
    request.poison = wb_poison[tag][0];
    wb_headers.delete(tag);
    wb_seen.delete(tag);
    on_send(request);
  endfunction

  function bit idle();
    return arrivals.size() == 0 && parked.size() == 0 && parked_acks.size() == 0 &&
        rsp_queue.size() == 0 && beat_queue.size() == 0 && !lreq_vif.valid &&
        wb_headers.size() == 0 && wb_seen.size() == 0 && !wb_vif.valid;
  endfunction

  // test helpers
  function int unsigned count_sent(line_addr_t line, d2h_req_op_e op);
    int unsigned total;
    total = 0;
    foreach (sent[i]) begin
      if (sent[i].line == line && sent[i].op == op) begin
        total++;
      end
    end
    return total;
  endfunction

  function int unsigned count_line(line_addr_t line);
    int unsigned total;
    total = 0;
    foreach (sent[i]) begin
      if (sent[i].line == line) begin
        total++;
      end
    end
    return total;
  endfunction

  function bit find_sent(line_addr_t line, d2h_req_op_e op, int unsigned nth,
                         output link_request_t found);
    int unsigned seen;
    seen = 0;
    foreach (sent[i]) begin
      if (sent[i].line == line && sent[i].op == op) begin
        if (seen == nth) begin
          found = sent[i];
          return 1'b1;
        end
        seen++;
      end
    end
    return 1'b0;
  endfunction

  function bit find_delivery(link_tag_t tag, h2d_rsp_op_e op, output longint cycle);
    foreach (delivered[i]) begin
      if (delivered[i].rsp.tag == tag && delivered[i].rsp.op == op) begin
        cycle = delivered[i].cycle;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void force_choice(line_addr_t line, grant_choice_e choice);
    forced[line].push_back(choice);
  endfunction
endclass
