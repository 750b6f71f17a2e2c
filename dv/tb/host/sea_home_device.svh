typedef enum int {
  PAGE_HOST,
  PAGE_ACQUIRING,
  PAGE_GRANTED
} home_page_state_e;

typedef enum int {
  HOST_FOR_PEER,
  HOST_FOR_GRANT,
  HOST_WRITE
} home_host_use_e;

// one host request to device memory
typedef struct {
  h2d_req_op_e     op;
  home_host_use_e  purpose;
  line_t           line;
  bit              sent;
  bit              answered;
  bit [1:0]        beats;
  line_data_t      data;
  bit              poison;
  bit [63:0]       mask;
  bit              written;
  longint unsigned issued;
  bit              late;
  d2h_req_t        request;
  longint unsigned arrival;
  mesi_e           granted;
  bit              exclusive;
} home_host_request_t;

typedef struct {
  line_t address;
  bit    exclusive;
  bit    race;
} home_peer_wait_t;

// the home's side of device memory: HostRd before data grants, HostWr of dirty data, and
// BiasAcquire recalls; also the single-writable-copy check against the bias the testbench knows
class sea_home_device;

  // device window in pages and the bias table offset in device memory
  line_t window_base;
  line_t window_limit;
  longint unsigned table_offset;

  // knobs
  int unsigned extra_mask_percent = 30;
  int unsigned acquire_bound = 4000;
  int unsigned bias_grant_delay = 0;
  // a HostRd for a grant leaves no earlier than this many cycles after the device's request
  int unsigned grant_read_delay = 0;
  // bound from a HostRd or HostWr on h2d REQ to its answer on d2h RSP, 0 for none
  longint unsigned host_read_bound = 0;
  longint unsigned host_write_bound = 0;

  // deliberate fault: BiasGrant leaves the second agent's copies in place
  bit fault_skip_recall = 1'b0;

  // a slow d2h RSP: a BiasGrantAck is checked on arrival and taken only once this is cleared
  bit hold_bias_grant_ack = 1'b0;
  // the peer is served from the data a snoop has just forwarded, without a HostRd
  bit peer_from_forward = 1'b0;

  string name = "home_device";
  sea_home_model home;
  sea_coherence_checker coherence;
  longint unsigned cycle;

  // bias as the testbench knows it: the table as last written, and the acquisition in progress
  bit table_device[line_t];
  home_page_state_e acquire_state[line_t];
  longint unsigned acquire_start[line_t];
  bit table_error_pages[line_t];

  // host requests and their queue
  home_host_request_t requests[int unsigned];
  int unsigned send_queue[$];
  home_host_request_t backlog[$];
  bit known[line_t];
  // granted E or M without data since the home last read or wrote them, so the device may have
  // cleaned them to device memory directly and the home's copy no longer shows what changed
  bit stale[line_t];
  home_peer_wait_t peer_held[$];
  line_t acquire_held[$];
  line_t acks_held[$];
  bit forwarded[line_t];
  link_tag_t grant_tags[link_tag_t];

  // checker state; direct holds the lines the device took from device memory itself, which
  // it may hold writable until the page's flip to host bias ends
  int unsigned violations;
  bit failing[line_t];
  bit direct[line_t];
  int unsigned direct_max;
  bit requests_abandoned;

  // statistics
  int unsigned host_reads;
  int unsigned host_writes;
  int unsigned empty_writes;
  int unsigned poisoned_reads;
  int unsigned read_grants;
  int unsigned peer_reads;
  int unsigned acquires;
  int unsigned acquire_recalls;
  int unsigned bias_grants;
  int unsigned held_acquires;
  int unsigned acquires_before_ack;
  int unsigned ack_window_retries;
  int unsigned peer_holds;
  longint unsigned acquire_max;
  longint unsigned acquire_last;
  longint unsigned line_checks;
  longint unsigned host_read_max;
  longint unsigned host_write_max;
  int unsigned late_host_requests;

  function new(sea_home_model home, line_t window_base, line_t window_limit,
               longint unsigned table_offset);
    this.home = home;
    this.window_base = window_base;
    this.window_limit = window_limit;
    this.table_offset = table_offset;
    home.device = this;
  endfunction

  function bit owns(line_t line);
    return (line >> 6) >= window_base && (line >> 6) < window_limit;
  endfunction

  function line_t page_of(line_t line);
    return line >> 6;
  endfunction

  function longint unsigned offset_of(line_t line);
    return longint'(line - (window_base << 6)) << 6;
  endfunction

  function line_t line_of_offset(longint unsigned offset);
    return (window_base << 6) + line_t'(offset >> 6);
  endfunction

  // the page is the device's: table bit set, or granted and not yet acknowledged
  function bit device_side(line_t page);
    // a page whose table read fails is served as host bias
    if (table_error_pages.exists(page)) begin
      return 1'b0;
    end
    return (table_device.exists(page) && table_device[page]) ||
        (acquire_state.exists(page) && acquire_state[page] == PAGE_GRANTED && !ack_held(page));
  endfunction

  function bit ack_held(line_t page);
    foreach (acks_held[index]) begin
      if (acks_held[index] == page) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void set_table(line_t page, bit device);
    table_device[page] = device;
  endfunction

  local function void error(string message);
    violations++;
    sea_tb_report::error(name, message);
  endfunction

  function bit busy();
    return requests.size() != 0 || backlog.size() != 0 || peer_held.size() != 0 || acquire_state.size() != 0;
  endfunction

  // home hooks

  // a device request for a line of device memory
  function void device_request(d2h_req_t request);
    if (!owns(request.line)) begin
      return;
    end
    forwarded.delete(request.line);
    if (request.op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN}) begin
      error($sformatf(
            "%s for device memory line 0x%0h; dirty device lines go to device memory directly",
            d2h_req_name(
                request.op
            ),
            request.line
            ));
    end else if (table_error_pages.exists(page_of(request.line))) begin
      return;
    end else if (device_side(
            page_of(request.line)
        ) || (acquire_state.exists(
            page_of(request.line)
        ) && acquire_state[page_of(
            request.line
        )] == PAGE_ACQUIRING)) begin
      error($sformatf(
            "%s for line 0x%0h of page 0x%0h, which is in device bias or being acquired",
            d2h_req_name(
                request.op
            ),
            request.line,
            page_of(
                request.line
            )
            ));
    end
  endfunction

  // a request to a page whose BiasGrantAck has arrived but is not yet taken gets Retry
  function bit retry_before_ack(d2h_req_t request);
    if (!owns(request.line) || !ack_held(page_of(request.line)) ||
        !(request.op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE})) begin
      return 1'b0;
    end
    ack_window_retries++;
    return 1'b1;
  endfunction

  // a data grant waits for HostRd; returns 1 when this class takes over the grant
  function bit defer_grant(d2h_req_t request, longint unsigned arrival, mesi_e granted,
                           bit with_data);
    home_host_request_t item;
    if (owns(request.line) && !with_data && granted != MESI_S) begin
      stale[request.line] = 1'b1;
    end
    if (!owns(request.line) || !with_data) begin
      return 1'b0;
    end
    read_grants++;
    item.op = HREQ_RD;
    item.purpose = HOST_FOR_GRANT;
    item.line = request.line;
    item.request = request;
    item.arrival = arrival;
    item.granted = granted;
    queue(item);
    if (granted != MESI_S) begin
      known.delete(request.line);
    end
    return 1'b1;
  endfunction

  function void note_grant(link_tag_t tag, line_t line);
    if (owns(line)) begin
      grant_tags[tag] = tag;
    end
  endfunction

  // the peer asks for a line of device memory; returns 1 when held or read first
  function bit defer_peer(line_t address, bit exclusive, bit race);
    home_host_request_t item;
    if (!owns(address)) begin
      return 1'b0;
    end
    if (acquire_state.exists(page_of(address))) begin
      peer_holds++;
      peer_held.push_back('{address: address, exclusive: exclusive, race: race});
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // the line is free for the peer; a copy it lacks is read from device memory first
  function bit read_for_peer(line_t address, bit exclusive);
    home_host_request_t item;
    sea_home_line line;
    if (!owns(address) || home.peer.state_of(address) != MESI_I) begin
      return 1'b0;
    end
    if (peer_from_forward && forwarded.exists(address)) begin
      forwarded.delete(address);
      return 1'b0;
    end
    peer_reads++;
    item.op = HREQ_RD;
    item.purpose = HOST_FOR_PEER;
    item.line = address;
    item.exclusive = exclusive;
    line = home.entry(address);
    line.snoop_wanted = 1'b1;
    queue(item);
    return 1'b1;
  endfunction

  // dirty data the home holds goes back with HostWr, under a mask of the changed bytes
  function void write_back(line_t line, line_data_t data, bit poison);
    home_host_request_t item;
    line_data_t old_data;
    bit [63:0] mask;
    // the home's own poisoning at LinkReset writes nothing to device memory, but a writeback
    // of the peer in that cycle, after the host requests were abandoned, goes out at link up
    if (!owns(line) || (home.phase != LINK_UP && !requests_abandoned)) begin
      return;
    end
    mask = '1;
    if (known.exists(line) && !poison && !home.read_poison(line)) begin
      old_data = home.read_memory(line);
      mask = '0;
      for (int index = 0; index < 64; index++) begin
        if (data[index*8+:8] != old_data[index*8+:8] || home.random.percent(
                extra_mask_percent
            )) begin
          mask[index] = 1'b1;
        end
      end
    end
    // the mask draws stay the same either way, so that the runs keep their random stream
    if (stale.exists(line)) begin
      mask = '1;
      stale.delete(line);
    end
    item.op = HREQ_WR;
    item.purpose = HOST_WRITE;
    item.line = line;
    item.data = data;
    item.poison = poison;
    item.mask = mask;
    queue(item);
    known[line] = 1'b1;
    if (peer_from_forward) begin
      forwarded[line] = 1'b1;
    end
  endfunction

  // a request waits in the backlog while all 64 host tags are outstanding
  local function void queue(home_host_request_t item);
    int unsigned tag;
    for (tag = 0; tag < (1 << HOST_TAG_W); tag++) begin
      if (!requests.exists(tag)) begin
        break;
      end
    end
    if (tag == (1 << HOST_TAG_W) || backlog.size() != 0) begin
      backlog.push_back(item);
      return;
    end
    requests[tag] = item;
    send_queue.push_back(tag);
  endfunction

  local function void drain_backlog();
    for (int unsigned tag = 0; tag < (1 << HOST_TAG_W) && backlog.size() != 0; tag++) begin
      if (!requests.exists(tag)) begin
        requests[tag] = backlog.pop_front();
        send_queue.push_back(tag);
      end
    end
  endfunction

  // BiasAcquire for the page whose first line the request names
  function void bias_acquire(d2h_req_t request);
    line_t page;
    page = page_of(request.line);
    if (request.line[5:0] != 0 || !owns(request.line)) begin
      error($sformatf(
            "BiasAcquire names line 0x%0h, not the first line of a device page", request.line));
    end
    if (acquire_state.exists(page)) begin
      if (acquire_state[page] == PAGE_GRANTED && ack_held(page)) begin
        acquires_before_ack++;
      end
      held_acquires++;
      acquire_held.push_back(page);
      return;
    end
    start_acquire(page);
  endfunction

  local function void start_acquire(line_t page);
    acquires++;
    acquire_state[page] = PAGE_ACQUIRING;
    acquire_start[page] = cycle;
  endfunction

  // each cycle: recall the page from the peer, then grant once nothing of it is in flight
  local function void progress_acquire(line_t page);
    line_t line;
    bit quiet;
    bit held[line_t];
    quiet = 1'b1;
    foreach (peer_held[index]) begin
      held[peer_held[index].address] = 1'b1;
    end
    for (int index = 0; index < 64; index++) begin
      line = (page << 6) + line_t'(index);
      if (held.exists(line)) begin
        // a held upgrade keeps a clean copy, which goes without data
        if (home.peer.state_of(line) == MESI_S) begin
          acquire_recalls++;
          home.peer.state[line] = MESI_I;
        end
      end else if (home.peer.waiting.exists(line)) begin
        quiet = 1'b0;
      end else if (home.peer.state_of(line) != MESI_I && !fault_skip_recall) begin
        acquire_recalls++;
        home.peer.recall(line, 1'b1);
      end
      if (home.lines.exists(
              line
          ) && (home.lines[line].open_requests != 0 || home.lines[line].snoop_busy ||
                home.lines[line].snoop_wanted)) begin
        quiet = 1'b0;
      end
    end
    foreach (requests[tag]) begin
      if (page_of(requests[tag].line) == page) begin
        quiet = 1'b0;
      end
    end
    foreach (backlog[index]) begin
      if (page_of(backlog[index].line) == page) begin
        quiet = 1'b0;
      end
    end
    foreach (home.rsp_queue[index]) begin
      if (page_of(home.rsp_queue[index].line) == page) begin
        quiet = 1'b0;
      end
    end
    foreach (home.data_queue[index]) begin
      if (home.data_queue[index].message.kind == HDATA_GRANT && grant_tags.exists(
              link_tag_t'(home.data_queue[index].message.tag)
          )) begin
        quiet = 1'b0;
      end
    end
    if (cycle - acquire_start[page] < bias_grant_delay) begin
      quiet = 1'b0;
    end
    if (!quiet) begin
      if (cycle - acquire_start[page] == acquire_bound + bias_grant_delay) begin
        error($sformatf(
              "BiasAcquire for page 0x%0h not granted after %0d cycles", page, acquire_bound));
      end
      return;
    end

    // the page is the device's from here; the home keeps no record of its lines
    for (int index = 0; index < 64; index++) begin
      line = (page << 6) + line_t'(index);
      if (home.lines.exists(line)) begin
        home.lines[line].device = MESI_I;
        home.lines[line].grant_pending = 1'b0;
      end
      if (coherence != null) begin
        coherence.possible.delete(line);
      end
      known.delete(line);
    end
    bias_grants++;
    acquire_state[page] = PAGE_GRANTED;
    home.send_bias_grant(page << 6);
    acquire_last = cycle - acquire_start[page];
    if (cycle - acquire_start[page] > acquire_max) begin
      acquire_max = cycle - acquire_start[page];
    end
  endfunction

  // outstanding host requests in the order they went out, then those still to go in the order
  // they would have gone
  function void replay_order(ref int unsigned tags[$]);
    int unsigned later[$];
    bit listed[int unsigned];
    tags.delete();
    foreach (requests[tag]) begin
      int index;
      if (!requests[tag].sent) begin
        continue;
      end
      index = tags.size();
      while (index > 0 && requests[tags[index-1]].issued > requests[tag].issued) begin
        index--;
      end
      tags.insert(index, tag);
    end
    foreach (send_queue[index]) begin
      if (requests.exists(send_queue[index]) && !requests[send_queue[index]].sent) begin
        later.push_back(send_queue[index]);
        listed[send_queue[index]] = 1'b1;
      end
    end
    foreach (requests[tag]) begin
      if (!requests[tag].sent && !listed.exists(tag)) begin
        later.push_back(tag);
      end
    end
    foreach (later[index]) begin
      tags.push_back(later[index]);
    end
  endfunction

  // the home abandons grants and acquisitions; its own reads and writes start again in the
  // order they first went out, so a read behind a write to its line stays behind it
  function void link_reset();
    int unsigned tags[$];
    sea_home_line line;
    home_peer_wait_t waiting[$];
    replay_order(tags);
    send_queue.delete();
    for (int index = backlog.size() - 1; index >= 0; index--) begin
      if (backlog[index].purpose == HOST_FOR_GRANT) begin
        backlog.delete(index);
      end
    end
    foreach (tags[index]) begin
      if (requests[tags[index]].purpose == HOST_FOR_GRANT) begin
        requests.delete(tags[index]);
        continue;
      end
      requests[tags[index]].sent = 1'b0;
      requests[tags[index]].answered = 1'b0;
      requests[tags[index]].beats = 2'b00;
      send_queue.push_back(tags[index]);
      if (requests[tags[index]].purpose == HOST_FOR_PEER) begin
        line = home.entry(requests[tags[index]].line);
        line.snoop_wanted = 1'b1;
      end
    end
    acquire_state.delete();
    acquire_start.delete();
    acquire_held.delete();
    acks_held.delete();
    forwarded.delete();
    grant_tags.delete();
    waiting = peer_held;
    peer_held.delete();
    requests_abandoned = 1'b1;
    foreach (waiting[index]) begin
      home.peer_acquire(waiting[index].address, waiting[index].exclusive, waiting[index].race);
    end
  endfunction

  // device responses and host read data

  function void receive_response(d2h_rsp_t response);
    if (response.op == DRSP_BIAS_GRANT_ACK) begin
      bias_grant_ack(response);
      return;
    end
    if (!requests.exists(response.tag) || !requests[response.tag].sent) begin
      error($sformatf(
            "device response opcode %0d for host tag %0d, which is not outstanding",
            response.op,
            response.tag
            ));
      return;
    end
    if ((response.op == DRSP_HOST_RD_DATA) != (requests[response.tag].op == HREQ_RD)) begin
      error($sformatf(
            "device response opcode %0d answers a %s",
            response.op,
            requests[response.tag].op == HREQ_RD ? "HostRd" : "HostWr"
            ));
    end
    if (requests[response.tag].answered) begin
      error($sformatf("second response for host tag %0d", response.tag));
    end
    requests[response.tag].answered = 1'b1;
    answer_time(response.tag);
    try_complete(response.tag);
  endfunction

  function void receive_data(d2h_data_t beat);
    int unsigned tag;
    tag = beat.tag[HOST_TAG_W-1:0];
    if (beat.tag[LINK_TAG_W-1:HOST_TAG_W] != 0) begin
      error($sformatf("host read data tag 0x%0h has bits above the host tag", beat.tag));
    end
    if (!requests.exists(tag) || !requests[tag].sent || requests[tag].op != HREQ_RD) begin
      error($sformatf("host read data for host tag %0d, which has no HostRd outstanding", tag));
      return;
    end
    if (requests[tag].beats[beat.beat]) begin
      error($sformatf("host read data repeats beat %0d of tag %0d", beat.beat, tag));
    end
    requests[tag].beats[beat.beat] = 1'b1;
    requests[tag].data[beat.beat*BEAT_W+:BEAT_W] = beat.data;
    requests[tag].poison |= beat.poison;
    try_complete(tag);
  endfunction

  // the request's time on the link against its bound
  local function void answer_time(int unsigned tag);
    longint unsigned taken;
    taken = cycle - requests[tag].issued;
    if (requests[tag].op == HREQ_RD) begin
      host_read_max = taken > host_read_max ? taken : host_read_max;
    end else begin
      host_write_max = taken > host_write_max ? taken : host_write_max;
    end
    check_late(tag);
  endfunction

  local function void check_late(int unsigned tag);
    longint unsigned bound;
    bound = requests[tag].op == HREQ_RD ? host_read_bound : host_write_bound;
    if (bound == 0 || requests[tag].late || cycle - requests[tag].issued <= bound) begin
      return;
    end
    requests[tag].late = 1'b1;
    late_host_requests++;
    error($sformatf(
          "%s tag %0d of line 0x%0h, sent at cycle %0d, %s after %0d cycles, bound %0d",
          requests[tag].op == HREQ_RD ? "HostRd" : "HostWr",
          tag,
          requests[tag].line,
          requests[tag].issued,
          requests[tag].answered ? "answered" : "still unanswered",
          cycle - requests[tag].issued,
          bound
          ));
  endfunction

  local function void try_complete(int unsigned tag);
    home_host_request_t item;
    sea_home_line line;
    item = requests[tag];
    if (!item.answered || (item.op == HREQ_RD && item.beats != 2'b11)) begin
      return;
    end
    requests.delete(tag);

    // the device serves a host request only once the page is in host bias
    if (table_device.exists(
            page_of(item.line)
        ) && table_device[page_of(
            item.line
        )] && !table_error_pages.exists(
            page_of(item.line)
        )) begin
      error($sformatf(
            "%s of line 0x%0h answered while page 0x%0h is in device bias in the table",
            item.op == HREQ_RD ? "HostRd" : "HostWr",
            item.line,
            page_of(
                item.line
            )
            ));
    end
    if (item.op == HREQ_WR) begin
      host_writes++;
      if (item.mask != 0 && !item.written) begin
        error($sformatf(
              "HostWrAck for line 0x%0h before its device memory write response", item.line));
      end
      return;
    end

    host_reads++;
    if (item.poison) begin
      poisoned_reads++;
    end
    home.memory[item.line] = item.data;
    home.memory_poison[item.line] = item.poison;
    stale.delete(item.line);
    if (item.purpose == HOST_FOR_GRANT) begin
      if (item.granted != MESI_S) begin
        known.delete(item.line);
      end else begin
        known[item.line] = 1'b1;
      end
      home.schedule_grant(item.request, item.arrival, item.granted, 1'b1);
      return;
    end
    known[item.line] = 1'b1;
    line = home.entry(item.line);
    line.snoop_wanted = 1'b0;
    home.peer.acquired(item.line, item.exclusive);
    home.finish_line(item.line);
  endfunction

  local function void bias_grant_ack(d2h_rsp_t response);
    line_t page;
    bit found;
    if (response.tag != 0) begin
      error($sformatf("BiasGrantAck with tag %0d, not zero", response.tag));
    end
    foreach (acquire_state[key]) begin
      if (acquire_state[key] == PAGE_GRANTED && !ack_held(key)) begin
        page  = key;
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      error("BiasGrantAck with no BiasGrant outstanding");
      return;
    end
    // a page whose table read fails stays in host bias, and its acquisition still ends
    if (!(table_device.exists(page) && table_device[page]) && !table_error_pages.exists(page)) begin
      error($sformatf("BiasGrantAck for page 0x%0h before its table bit was written", page));
    end
    if (hold_bias_grant_ack) begin
      acks_held.push_back(page);
      return;
    end
    take_ack(page);
  endfunction

  local function void take_ack(line_t page);
    acquire_state.delete(page);
    acquire_start.delete(page);

    // held peer operations and a second acquisition of the page go ahead
    for (int index = 0; index < acquire_held.size(); index++) begin
      if (acquire_held[index] == page) begin
        acquire_held.delete(index);
        start_acquire(page);
        break;
      end
    end
    if (!acquire_state.exists(page)) begin
      release_peer(page);
    end
  endfunction

  local function void release_peer(line_t page);
    home_peer_wait_t waiting[$];
    waiting = peer_held;
    peer_held.delete();
    foreach (waiting[index]) begin
      if (page_of(waiting[index].address) == page) begin
        home.peer_acquire(waiting[index].address, waiting[index].exclusive, waiting[index].race);
      end else begin
        peer_held.push_back(waiting[index]);
      end
    end
  endfunction

  // one host request a cycle, never to a page between BiasGrant and BiasGrantAck
  function bit next_request(output h2d_req_t message);
    int unsigned tag;
    for (int index = 0; index < send_queue.size(); index++) begin
      tag = send_queue[index];
      if (acquire_state.exists(
              page_of(requests[tag].line)
          ) && acquire_state[page_of(
              requests[tag].line
          )] == PAGE_GRANTED) begin
        continue;
      end
      if (requests[tag].purpose == HOST_FOR_GRANT &&
          cycle < requests[tag].arrival + grant_read_delay) begin
        continue;
      end
      if (home.h2d_credits[H2D_REQ] == 0) begin
        return 1'b0;
      end
      if (requests[tag].op == HREQ_WR && home.h2d_credits[H2D_DATA] < 2) begin
        return 1'b0;
      end
      send_queue.delete(index);
      home.h2d_credits[H2D_REQ]--;
      requests[tag].sent = 1'b1;
      requests[tag].issued = cycle;
      requests[tag].late = 1'b0;
      message.op = requests[tag].op;
      message.tag = HOST_TAG_W'(tag);
      message.line = requests[tag].line;
      if (requests[tag].op == HREQ_WR) begin
        if (requests[tag].mask == 0) begin
          empty_writes++;
        end
        home.push_host_write(tag, requests[tag].data, requests[tag].mask, requests[tag].poison);
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // each cycle, after the home has acted
  function void step();
    line_t pages[$];
    if (home.phase == LINK_UP) begin
      requests_abandoned = 1'b0;
    end
    drain_backlog();
    while (!hold_bias_grant_ack && acks_held.size() != 0) begin
      take_ack(acks_held.pop_front());
    end
    foreach (acquire_state[page]) begin
      if (acquire_state[page] == PAGE_ACQUIRING) begin
        pages.push_back(page);
      end
    end
    foreach (pages[index]) begin
      progress_acquire(pages[index]);
    end
    foreach (requests[tag]) begin
      if (requests[tag].sent && !requests[tag].answered) begin
        check_late(tag);
      end
    end
    foreach (grant_tags[tag]) begin
      bit pending;
      foreach (home.data_queue[index]) begin
        if (home.data_queue[index].message.kind == HDATA_GRANT &&
            link_tag_t'(home.data_queue[index].message.tag) == tag) begin
          pending = 1'b1;
        end
      end
      if (!pending) begin
        grant_tags.delete(tag);
      end
    end
    check();
  endfunction

  // the device's level of a device memory line: link grants for host bias, its own reads
  // and writes for device bias
  function int unsigned device_level(line_t line);
    int unsigned level;
    level = coherence != null ? coherence.device_level(line) : 0;
    if (direct.exists(line)) begin
      level = 2;
    end
    return level;
  endfunction

  // no line of device memory is valid on both sides with either copy writable, checked every
  // cycle; a peer copy in a page that is the device's is a violation on its own
  function void check();
    int unsigned device;
    int unsigned peer;
    foreach (home.peer.state[line]) begin
      if (!owns(line) || home.peer.state[line] == MESI_I) begin
        continue;
      end
      line_checks++;
      device = device_level(line);
      peer   = state_level(home.peer.state[line]);
      if ((device == 2 && peer != 0) || (peer == 2 && device != 0)) begin
        violation(line, $sformatf(
                  "line 0x%0h valid on both sides: device level %0d, peer holds %s",
                  line,
                  device,
                  state_name(
                      home.peer.state[line]
                  )
                  ));
      end else if (device_side(page_of(line))) begin
        violation(line, $sformatf(
                  "peer holds line 0x%0h in %s while page 0x%0h is the device's",
                  line,
                  state_name(
                      home.peer.state[line]
                  ),
                  page_of(
                      line
                  )
                  ));
      end else if (failing.exists(line)) begin
        failing.delete(line);
      end
    end
  endfunction

  local function void violation(line_t line, string message);
    if (failing.exists(line)) begin
      return;
    end
    failing[line] = 1'b1;
    error(message);
  endfunction

  // device memory events, as the memory model reports them

  function void table_write(longint unsigned offset, line_data_t data, bit [63:0] strobes);
    longint unsigned word_offset;
    line_t page;
    for (int byte_index = 0; byte_index < 64; byte_index++) begin
      if (!strobes[byte_index]) begin
        continue;
      end
      word_offset = offset + byte_index - table_offset;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        page = window_base + line_t'(word_offset * 8 + bit_index);
        if (page < window_limit) begin
          if (!data[byte_index*8+bit_index]) begin
            drop_direct(page);
          end
          table_device[page] = data[byte_index*8+bit_index];
        end
      end
    end
  endfunction

  // the flip to host bias has flushed every line of the page before its table write
  function void drop_direct(line_t page);
    for (int index = 0; index < 64; index++) begin
      direct.delete((page << 6) + line_t'(index));
    end
  endfunction

  function bit table_line(longint unsigned offset);
    longint unsigned pages;
    pages = longint'(window_limit - window_base);
    return offset + 64 > (table_offset & ~64'h3f) && offset < table_offset + (pages + 7) / 8;
  endfunction

  // the device reads a host-bias line only for a HostRd
  function void device_read(longint unsigned offset);
    line_t line;
    if (table_line(offset)) begin
      return;
    end
    line = line_of_offset(offset);
    if (device_side(page_of(line))) begin
      note_direct(line);
      return;
    end
    foreach (requests[tag]) begin
      if (requests[tag].sent && requests[tag].op == HREQ_RD && requests[tag].line == line) begin
        return;
      end
    end
    if (table_error_pages.exists(page_of(line))) begin
      return;
    end
    error($sformatf("device read host-bias line 0x%0h itself, with no HostRd for it", line));
  endfunction

  function void note_direct(line_t line);
    direct[line] = 1'b1;
    if (direct.size() > direct_max) begin
      direct_max = direct.size();
    end
  endfunction

  // a device write to a line the peer holds modified must be a HostWr of the home's
  function void device_write(longint unsigned offset);
    line_t line;
    if (table_line(offset)) begin
      return;
    end
    line = line_of_offset(offset);
    if (device_side(page_of(line))) begin
      note_direct(line);
    end
    if (home.peer.state_of(line) != MESI_M) begin
      return;
    end
    foreach (requests[tag]) begin
      if (requests[tag].sent && requests[tag].op == HREQ_WR && requests[tag].line == line) begin
        return;
      end
    end
    error($sformatf("device wrote line 0x%0h while the peer holds it modified", line));
  endfunction

  // the first sent HostWr to the line under these strobes has its write response
  function void device_write_done(longint unsigned offset, bit [63:0] strobes);
    line_t line;
    line = line_of_offset(offset);
    foreach (requests[tag]) begin
      if (requests[tag].sent && requests[tag].op == HREQ_WR && requests[tag].line == line &&
          requests[tag].mask == strobes && !requests[tag].written) begin
        requests[tag].written = 1'b1;
        return;
      end
    end
  endfunction

  function bit explains_partial(longint unsigned offset, bit [63:0] strobes);
    line_t line;
    if (table_line(offset)) begin
      return 1'b1;
    end
    line = line_of_offset(offset);
    foreach (requests[tag]) begin
      if (requests[tag].sent && requests[tag].op == HREQ_WR && requests[tag].line == line &&
          requests[tag].mask == strobes) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void final_report();
    void'(sea_tb_report::check(
        requests.size() == 0,
        name,
        $sformatf(
            "%0d host requests unanswered at the end", requests.size())
    ));
    void'(sea_tb_report::check(
        acquire_state.size() == 0,
        name,
        $sformatf(
            "%0d bias acquisitions open at the end", acquire_state.size())
    ));
    sea_tb_report::info(name, statistics());
  endfunction

  function string statistics();
    return $sformatf(
        {
          "HostRd %0d (%0d for grants, %0d for the peer, %0d poisoned), HostWr %0d ",
          "(%0d empty), acquisitions %0d (%0d recalls, %0d held, %0d ahead of the ack), ",
          "BiasGrant %0d, %0d requests retried before a held ack, ",
          "peer operations held %0d, longest acquisition %0d cycles, %0d line checks, ",
          "%0d lines held from device memory at most, HostRd %0d and HostWr %0d cycles at most ",
          "on the link (%0d past the bound)"
        },
        host_reads,
        read_grants,
        peer_reads,
        poisoned_reads,
        host_writes,
        empty_writes,
        acquires,
        acquire_recalls,
        held_acquires,
        acquires_before_ack,
        bias_grants,
        ack_window_retries,
        peer_holds,
        acquire_max,
        line_checks,
        direct_max,
        host_read_max,
        host_write_max,
        late_host_requests
    );
  endfunction

endclass

