typedef enum int {
  DPAGE_HOST,
  DPAGE_DEVICE,
  DPAGE_TO_HOST,
  DPAGE_TO_DEVICE_FLUSH,
  DPAGE_TO_DEVICE_ACQUIRE,
  DPAGE_TO_DEVICE_TABLE
} dmem_page_e;

typedef struct {
  h2d_req_op_e op;
  int unsigned tag;
  line_t       line;
  bit [1:0]    beats;
  line_data_t  data;
  bit [63:0]   mask;
  bit          poison;
  bit          issued;
} dmem_host_t;

typedef enum int {
  DMEM_FAULT_NONE,
  DMEM_FAULT_EARLY_ACK,
  DMEM_FAULT_SERVE_DEVICE_BIAS,
  DMEM_FAULT_ACK_WITHOUT_TABLE
} dmem_fault_e;

// the D-build side of the device stand-in: host requests, flips and device-bias accesses
class sea_device_dmem;

  int unsigned flip_period_min = 200;
  int unsigned flip_period_max = 500;
  int unsigned access_percent = 20;
  dmem_fault_e fault = DMEM_FAULT_NONE;

  string name = "device_dmem";
  line_t window_base;
  int unsigned pages;
  longint unsigned table_offset;
  sea_devmem_driver driver;
  sea_selftest_memory memory;
  sea_host_random random;
  longint unsigned cycle;

  dmem_page_e page_state[int unsigned];
  bit [63:0] table_word;
  dmem_host_t hosts[$];
  d2h_rsp_t responses[$];
  d2h_data_t read_beats[$];
  int unsigned tokens_write[int unsigned];
  int unsigned token;
  int unsigned host_token[int unsigned];
  int unsigned page_writes[int unsigned];
  int unsigned table_token[int unsigned];
  line_t device_reads[int unsigned];
  line_t pool_lines[$];
  int unsigned access_page[int unsigned];
  int unsigned page_accesses[int unsigned];
  bit table_waiting[int unsigned];
  line_data_t device_expected[int unsigned];
  bit acquire_pending;
  int unsigned acquire_page;
  longint unsigned next_flip;
  int unsigned owed_requests;
  bit fault_done;

  int unsigned host_reads;
  int unsigned host_writes;
  int unsigned flips_to_host;
  int unsigned flips_to_device;
  int unsigned device_loads;
  int unsigned device_stores;
  int unsigned victim_writes;

  function new(sea_devmem_driver driver, sea_selftest_memory memory, longint unsigned seed,
               line_t window_base, int unsigned pages, longint unsigned table_offset);
    this.driver = driver;
    this.memory = memory;
    this.window_base = window_base;
    this.pages = pages;
    this.table_offset = table_offset;
    random = new(seed ^ 64'h646d_656d);
  endfunction

  function bit owns(line_t line);
    return (line >> 6) >= window_base && (line >> 6) < window_base + pages;
  endfunction

  function int unsigned page_index(line_t line);
    return int'((line >> 6) - window_base);
  endfunction

  function devmem_line_t offset_line(line_t line);
    return devmem_line_t'(line - (window_base << 6));
  endfunction

  function void set_bias(int unsigned page, bit device);
    page_state[page] = device ? DPAGE_DEVICE : DPAGE_HOST;
    table_word[page] = device;
  endfunction

  // the stand-in caches a line of device memory only while its page is in host bias
  function bit host_bias(line_t line);
    return page_state[page_index(line)] == DPAGE_HOST;
  endfunction

  function bit idle();
    return hosts.size() == 0 && responses.size() == 0 && read_beats.size() == 0 &&
        driver.idle() && !acquire_pending;
  endfunction

  function void clear();
    hosts.delete();
    responses.delete();
    read_beats.delete();
    tokens_write.delete();
    host_token.delete();
    page_writes.delete();
    table_token.delete();
    device_reads.delete();
    device_expected.delete();
    access_page.delete();
    page_accesses.delete();
    table_waiting.delete();
    acquire_pending = 1'b0;
    owed_requests   = 0;
    foreach (page_state[page]) begin
      page_state[page] = table_word[page] ? DPAGE_DEVICE : DPAGE_HOST;
    end
  endfunction

  // link ingress

  function void host_request(h2d_req_t request);
    dmem_host_t item;
    item.op   = request.op;
    item.tag  = request.tag;
    item.line = request.line;
    hosts.push_back(item);
  endfunction

  function void host_data(h2d_data_t beat);
    foreach (hosts[index]) begin
      if (hosts[index].op == HREQ_WR && hosts[index].tag == beat.tag[HOST_TAG_W-1:0] &&
          !hosts[index].issued) begin
        hosts[index].beats[beat.beat] = 1'b1;
        hosts[index].data[beat.beat*BEAT_W+:BEAT_W] = beat.data;
        hosts[index].mask[beat.beat*32+:32] = beat.mask;
        hosts[index].poison |= beat.poison;
        return;
      end
    end
    sea_tb_report::error(name, $sformatf("host write data for tag %0d with no HostWr", beat.tag));
  endfunction

  function void bias_grant();
    if (!acquire_pending || page_state[acquire_page] != DPAGE_TO_DEVICE_ACQUIRE) begin
      sea_tb_report::error(name, "BiasGrant with no BiasAcquire outstanding");
      return;
    end
    acquire_pending = 1'b0;
    page_state[acquire_page] = DPAGE_TO_DEVICE_TABLE;
    if (fault == DMEM_FAULT_ACK_WITHOUT_TABLE && !fault_done) begin
      fault_done = 1'b1;
      page_state[acquire_page] = DPAGE_DEVICE;
      responses.push_back('{op: DRSP_BIAS_GRANT_ACK, tag: '0});
      return;
    end
    table_word[acquire_page] = 1'b1;
    write_table(acquire_page);
  endfunction

  local function void write_table(int unsigned page);
    devmem_request_t request;
    bit [47:0] offset;
    offset = table_offset + (page / 64) * 8;
    request.write = 1'b1;
    request.id = 6'd63;
    request.line = offset[47:6];
    request.data = '0;
    request.data[offset[5:3]*64+:64] = table_word;
    request.strobes = 64'hff << (offset[5:3] * 8);
    request.token = token++;
    table_token[request.token] = page;
    driver.post(request);
  endfunction

  // each cycle: completions, host requests in order, flips and device-bias accesses
  function void step(line_t pool[$]);
    if (pool.size() != 0) begin
      pool_lines = pool;
    end
    while (driver.completions.size() != 0) begin
      complete(driver.completions.pop_front());
    end
    serve_hosts();
    if (next_flip == 0) begin
      next_flip = cycle + random.range(flip_period_min, flip_period_max);
    end
    if (cycle >= next_flip && !acquire_pending) begin
      next_flip = 0;
      start_flip();
    end
    if (random.percent(access_percent) && pool.size() != 0) begin
      device_access(pool[random.below(pool.size())]);
    end
  endfunction

  local function void serve_hosts();
    bit seen[line_t];

    // the table is written once the page's device-bias accesses have completed
    foreach (table_waiting[page]) begin
      if (!page_accesses.exists(page) || page_accesses[page] == 0) begin
        table_waiting.delete(page);
        write_table(page);
      end
    end
    foreach (hosts[index]) begin
      int unsigned page;
      if (hosts[index].issued || seen.exists(hosts[index].line)) begin
        seen[hosts[index].line] = 1'b1;
        continue;
      end
      seen[hosts[index].line] = 1'b1;
      if (!owns(hosts[index].line)) begin
        sea_tb_report::error(name, $sformatf(
                             "host request for line 0x%0h outside the window", hosts[index].line));
        hosts[index].issued = 1'b1;
        continue;
      end
      page = page_index(hosts[index].line);

      // a host request to a device-bias page flips it to host bias first
      if (page_state[page] == DPAGE_DEVICE && fault != DMEM_FAULT_SERVE_DEVICE_BIAS) begin
        flips_to_host++;
        page_state[page] = DPAGE_TO_HOST;
        table_word[page] = 1'b0;
        table_waiting[page] = 1'b1;
        continue;
      end
      if (page_state[page] inside {DPAGE_TO_HOST, DPAGE_TO_DEVICE_TABLE}) begin
        continue;
      end
      if (hosts[index].op == HREQ_WR && hosts[index].beats != 2'b11) begin
        continue;
      end
      issue_host(index);
    end
  endfunction

  local function void issue_host(int unsigned index);
    devmem_request_t request;
    hosts[index].issued = 1'b1;
    request.write = hosts[index].op == HREQ_WR;
    request.id = random.below(16);
    request.line = offset_line(hosts[index].line);
    request.data = hosts[index].data;
    request.strobes = hosts[index].mask;
    request.poison = hosts[index].poison;
    request.token = token++;
    host_token[request.token] = hosts[index].tag;
    if (request.write) begin
      if (hosts[index].mask == 0 || (fault == DMEM_FAULT_EARLY_ACK && !fault_done)) begin
        fault_done = fault_done || hosts[index].mask != 0;
        finish_host(hosts[index].tag, 1'b1, '0, 1'b0);
        if (hosts[index].mask == 0) begin
          return;
        end
        host_token[request.token] = 1 << HOST_TAG_W;
      end
    end
    driver.post(request);
  endfunction

  local function void finish_host(int unsigned tag, bit write, line_data_t data, bit poison);
    foreach (hosts[index]) begin
      if (hosts[index].tag == tag && hosts[index].issued) begin
        hosts.delete(index);
        break;
      end
    end
    owed_requests++;
    if (write) begin
      host_writes++;
      responses.push_back('{op: DRSP_HOST_WR_ACK, tag: HOST_TAG_W'(tag)});
      return;
    end
    host_reads++;
    responses.push_back('{op: DRSP_HOST_RD_DATA, tag: HOST_TAG_W'(tag)});
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      d2h_data_t item;
      item.kind = DDATA_HOST_RD;
      item.tag = LINK_TAG_W'(tag);
      item.beat = beat[0];
      item.poison = poison;
      item.data = data[beat*BEAT_W+:BEAT_W];
      read_beats.push_back(item);
    end
  endfunction

  local function void complete(devmem_completion_t done);
    int unsigned page;
    line_t line;
    line = (window_base << 6) + line_t'(done.line);
    if (page_writes.exists(done.token)) begin
      page_writes.delete(done.token);
    end
    if (table_token.exists(done.token)) begin
      page = table_token[done.token];
      table_token.delete(done.token);
      case (page_state[page])
        DPAGE_TO_HOST: page_state[page] = DPAGE_HOST;
        DPAGE_TO_DEVICE_TABLE: begin
          page_state[page] = DPAGE_DEVICE;
          responses.push_back('{op: DRSP_BIAS_GRANT_ACK, tag: '0});

          // engines use the page at once, ahead of any host request that flips it back
          foreach (pool_lines[index]) begin
            if (owns(pool_lines[index]) && page_index(pool_lines[index]) == page) begin
              device_access(pool_lines[index]);
            end
          end
        end
        default: sea_tb_report::error(name, "table write response in no flip");
      endcase
      return;
    end
    if (host_token.exists(done.token)) begin
      if (host_token[done.token] < (1 << HOST_TAG_W)) begin
        finish_host(host_token[done.token], done.write, done.data,
                    done.poison || done.response != RESP_OKAY);
      end
      host_token.delete(done.token);
      return;
    end
    if (access_page.exists(done.token)) begin
      page_accesses[access_page[done.token]]--;
      access_page.delete(done.token);
    end
    if (device_reads.exists(done.token)) begin
      void'(sea_tb_report::check(
          done.data == device_expected[done.token],
          name,
          $sformatf(
              "device-bias load of line 0x%0h: got %0h expected %0h",
              line,
              done.data[63:0],
              device_expected[done.token][63:0])
      ));
      memory.loads_checked++;
      device_reads.delete(done.token);
      device_expected.delete(done.token);
    end
  endfunction

  // software flip to device bias of a host-bias page with no host request waiting
  local function void start_flip();
    int unsigned page;
    page = random.below(pages);
    if (page_state[page] != DPAGE_HOST) begin
      return;
    end
    foreach (page_state[other]) begin
      if (page_state[other] inside {DPAGE_TO_DEVICE_FLUSH, DPAGE_TO_DEVICE_ACQUIRE,
                                    DPAGE_TO_DEVICE_TABLE}) begin
        return;
      end
    end
    foreach (hosts[index]) begin
      if (page_index(hosts[index].line) == page) begin
        return;
      end
    end
    flips_to_device++;
    page_state[page] = DPAGE_TO_DEVICE_FLUSH;
    acquire_page = page;
  endfunction

  // the stand-in calls this once its own copies of the page are gone
  function bit acquire_ready(output line_t acquire_line);
    if (!page_state.exists(
            acquire_page
        ) || page_state[acquire_page] != DPAGE_TO_DEVICE_FLUSH || acquire_pending) begin
      return 1'b0;
    end
    foreach (page_writes[token]) begin
      return 1'b0;
    end
    acquire_pending = 1'b1;
    page_state[acquire_page] = DPAGE_TO_DEVICE_ACQUIRE;
    acquire_line = (window_base + acquire_page) << 6;
    return 1'b1;
  endfunction

  function bit flushing(line_t line);
    return owns(line) && page_state[page_index(line)] != DPAGE_HOST;
  endfunction

  // a dirty line of device memory leaves the cache as a master write
  function void victim_write(line_t line, line_data_t data, bit poison);
    devmem_request_t request;
    victim_writes++;
    request.write = 1'b1;
    request.id = random.below(16);
    request.line = offset_line(line);
    request.data = data;
    request.strobes = '1;
    request.poison = poison;
    request.token = token++;
    page_writes[request.token] = page_index(line);
    driver.post(request);
  endfunction

  // device-bias loads read device memory, stores write whole lines
  local function void device_access(line_t line);
    devmem_request_t request;
    if (!owns(line) || page_state[page_index(line)] != DPAGE_DEVICE) begin
      return;
    end
    foreach (hosts[index]) begin
      if (page_index(hosts[index].line) == page_index(line)) begin
        return;
      end
    end
    request.id = random.below(16);
    request.line = offset_line(line);
    request.token = token++;
    access_page[request.token] = page_index(line);
    page_accesses[page_index(line)] = page_accesses.exists(page_index(line)) ?
        page_accesses[page_index(line)] + 1 : 1;
    if (random.percent(50)) begin
      device_loads++;
      device_reads[request.token] = line;
      device_expected[request.token] = memory.value(line);
    end else begin
      device_stores++;
      request.write = 1'b1;
      request.data = random.line_data();
      request.strobes = '1;
      memory.store(line, request.data, '1);
    end
    driver.post(request);
  endfunction

  function bit next_response(output d2h_rsp_t response);
    if (responses.size() == 0) begin
      return 1'b0;
    end
    response = responses.pop_front();
    return 1'b1;
  endfunction

  function string statistics();
    return $sformatf(
        {
          "HostRd %0d, HostWr %0d, flips to host %0d, to device %0d, device-bias loads %0d ",
          "stores %0d, victim writes %0d"
        },
        host_reads,
        host_writes,
        flips_to_host,
        flips_to_device,
        device_loads,
        device_stores,
        victim_writes
    );
  endfunction

endclass

