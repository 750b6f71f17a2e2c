typedef bit [AXI_ADDR_W-LINE_OFF_W-1:0] devmem_line_t;

typedef enum int {
  DEVMEM_READ_ISSUED,
  DEVMEM_WRITE_PRESENTED,
  DEVMEM_WRITE_ISSUED,
  DEVMEM_WRITE_DONE,
  DEVMEM_READ_DONE
} devmem_event_e;

// one event of the master's side; data, strobes and poison where they apply
typedef struct {
  devmem_event_e   kind;
  longint unsigned cycle;
  bit [5:0]        id;
  devmem_line_t    line;
  line_data_t      data;
  bit [63:0]       strobes;
  bit              poison;
  bit [1:0]        response;
  bit              applied;
} devmem_event_t;

// checkers that know why the master reads or writes a line
virtual class sea_devmem_observer;

  pure virtual function void devmem_event(devmem_event_t item);

  // a write with partial strobes is legal only where an observer knows its reason
  virtual function bit explains_partial(devmem_line_t line, bit [63:0] strobes);
    return 1'b0;
  endfunction

endclass

typedef struct {
  bit [1:0]    response;
  bit          on_read;
  bit          on_write;
  int unsigned remaining;
} devmem_error_t;

typedef struct {
  bit [5:0]        id;
  devmem_line_t    line;
  longint unsigned accepted;
  longint unsigned ready;
  line_data_t      data;
  bit [63:0]       strobes;
  bit              poison;
  bit [1:0]        response;
} devmem_pending_t;

typedef struct {
  bit [5:0]        id;
  bit [47:0]       address;
  longint unsigned cycle;
} devmem_address_t;

typedef struct {
  line_data_t      data;
  bit [63:0]       strobes;
  bit              last;
  bit              poison;
  longint unsigned cycle;
} devmem_wbeat_t;

// 512-bit AXI4 slave for device memory: one line a transfer, reordering across IDs
class sea_devmem_model;

  // latencies: a read answers L_r cycles after its AR handshake, a write L_w cycles after
  // the later of its AW and W handshakes
  int unsigned read_latency = 40;
  int unsigned write_latency = 40;
  int unsigned extra_percent = 0;
  int unsigned extra_max = 0;
  int unsigned ready_percent[3] = '{100, 100, 100};
  bit reorder = 1'b1;
  bit apply_failed_writes = 1'b0;
  // writes to these lines get no response until release_writes
  bit write_hold[devmem_line_t];
  longint unsigned memory_bytes = 64'h10_0000_0000;

  // deliberate fault: responses of one ID leave out of order
  bit fault_same_id_reorder = 1'b0;

  string name = "devmem";
  virtual sea_devmem_tb_if vif;
  sea_host_random random;
  longint unsigned seed;
  longint unsigned cycle;
  sea_devmem_observer observers[$];

  // memory image and injections
  line_data_t image[devmem_line_t];
  bit image_poison[devmem_line_t];
  devmem_error_t errors[devmem_line_t];
  int unsigned read_poison[devmem_line_t];

  // transfers in flight
  devmem_address_t aw_waiting[$];
  devmem_wbeat_t w_waiting[$];
  devmem_pending_t writes[$];
  devmem_pending_t reads[$];
  int unsigned unanswered_writes[devmem_line_t];
  bit b_busy;
  devmem_pending_t b_current;
  bit r_busy;
  devmem_pending_t r_current;

  // previous cycle of each master channel, for the stability rule
  bit aw_held;
  bit [72:0] aw_payload;
  bit w_held;
  bit [577:0] w_payload;
  bit ar_held;
  bit [72:0] ar_payload;

  // statistics
  int unsigned violations;
  int unsigned read_count;
  int unsigned write_count;
  int unsigned partial_writes;
  int unsigned poisoned_writes;
  int unsigned poisoned_reads;
  int unsigned error_responses;
  int unsigned overtakes;
  int unsigned outstanding_max;

  bit trace;

  function new(virtual sea_devmem_tb_if vif, longint unsigned seed);
    this.vif = vif;
    this.seed = seed;
    trace = $test$plusargs("DEVMEM_TRACE");
    random = new(seed ^ 64'h6465_766d);
  endfunction

  // memory image

  function line_data_t read_line(devmem_line_t line);
    return image.exists(line) ? image[line] : initial_line(seed, line);
  endfunction

  function bit line_poisoned(devmem_line_t line);
    return image_poison.exists(line) && image_poison[line];
  endfunction

  function void write_line(devmem_line_t line, line_data_t data, bit [63:0] strobes, bit poison);
    image[line] = merge_line(read_line(line), data, strobes);
    if (poison) begin
      image_poison[line] = 1'b1;
    end else if (strobes == '1) begin
      image_poison[line] = 1'b0;
    end
  endfunction

  function bit [63:0] read_word(bit [47:0] offset);
    line_data_t value;
    value = read_line(offset[47:6]);
    return value[offset[5:3]*64+:64];
  endfunction

  function void write_word(bit [47:0] offset, bit [63:0] value);
    line_data_t data;
    data = '0;
    data[offset[5:3]*64+:64] = value;
    write_line(offset[47:6], data, 64'hff << (offset[5:3] * 8), 1'b0);
  endfunction

  // injections: an error response on a line, count 0 for every access
  function void inject_error(devmem_line_t line, bit [1:0] response, bit on_read, bit on_write,
                             int unsigned count = 0);
    errors[line] = '{
        response: response,
        on_read: on_read,
        on_write: on_write,
        remaining: count
    };
  endfunction

  function void inject_read_poison(devmem_line_t line, int unsigned count = 1);
    read_poison[line] = count;
  endfunction

  function void clear_injections();
    errors.delete();
    read_poison.delete();
  endfunction

  local function bit [1:0] take_error(devmem_line_t line, bit write);
    bit [1:0] response;
    if (!errors.exists(line) || !(write ? errors[line].on_write : errors[line].on_read)) begin
      return RESP_OKAY;
    end
    response = errors[line].response;
    if (errors[line].remaining != 0) begin
      errors[line].remaining--;
      if (errors[line].remaining == 0) begin
        errors.delete(line);
      end
    end
    return response;
  endfunction

  function void violation(string message);
    violations++;
    sea_tb_report::error(name, message);
  endfunction

  local function void notify(devmem_event_t item);
    foreach (observers[index]) begin
      observers[index].devmem_event(item);
    end
  endfunction

  local function devmem_event_t make_event(devmem_event_e kind, bit [5:0] id, devmem_line_t line);
    devmem_event_t item;
    item.kind = kind;
    item.cycle = cycle;
    item.id = id;
    item.line = line;
    return item;
  endfunction

  function bit idle();
    return aw_waiting.size() == 0 && w_waiting.size() == 0 && writes.size() == 0 &&
        reads.size() == 0 && !b_busy && !r_busy;
  endfunction

  local function void clear();
    aw_waiting.delete();
    w_waiting.delete();
    writes.delete();
    reads.delete();
    unanswered_writes.delete();
    b_busy  = 1'b0;
    r_busy  = 1'b0;
    aw_held = 1'b0;
    w_held  = 1'b0;
    ar_held = 1'b0;
  endfunction

  task run();
    clear();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      cycle++;
      step();
    end
  endtask

  function void drive_idle();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.arready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
    vif.rvalid <= 1'b0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
    vif.ruser <= '0;
  endfunction

  local function void step();
    if (!vif.rst_n) begin
      clear();
      drive_idle();
      return;
    end
    stability();
    if (vif.awvalid && vif.awready) begin
      accept_aw();
    end
    if (vif.wvalid && vif.wready) begin
      accept_w();
    end
    pair_writes();
    if (vif.arvalid && vif.arready) begin
      accept_ar();
    end
    if (b_busy && vif.bready) begin
      finish_b();
    end
    if (r_busy && vif.rready) begin
      r_busy = 1'b0;
    end
    if (reads.size() + writes.size() > outstanding_max) begin
      outstanding_max = reads.size() + writes.size();
    end
    if (!b_busy) begin
      start_b();
    end
    if (!r_busy) begin
      start_r();
    end
    vif.awready <= random.percent(ready_percent[0]);
    vif.wready <= random.percent(ready_percent[1]);
    vif.arready <= random.percent(ready_percent[2]);
    vif.bvalid <= b_busy;
    vif.bid <= b_current.id;
    vif.bresp <= b_current.response;
    vif.rvalid <= r_busy;
    vif.rid <= r_current.id;
    vif.rdata <= r_current.data;
    vif.rresp <= r_current.response;
    vif.rlast <= r_busy;
    vif.ruser <= r_current.poison;
  endfunction

  // valid stays high and the payload stays put until ready
  local function void stability();
    bit [72:0] aw_now;
    bit [577:0] w_now;
    bit [72:0] ar_now;
    devmem_event_t item;
    aw_now = {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst};
    w_now  = {vif.wdata, vif.wstrb, vif.wlast, vif.wuser};
    ar_now = {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst};
    if (aw_held && (!vif.awvalid || aw_now != aw_payload)) begin
      violation("AW changed or dropped valid before awready");
    end
    if (w_held && (!vif.wvalid || w_now != w_payload)) begin
      violation("W changed or dropped valid before wready");
    end
    if (ar_held && (!vif.arvalid || ar_now != ar_payload)) begin
      violation("AR changed or dropped valid before arready");
    end
    if (vif.awvalid && !aw_held) begin
      notify(make_event(DEVMEM_WRITE_PRESENTED, vif.awid, vif.awaddr[47:6]));
    end
    aw_held = vif.awvalid && !vif.awready;
    w_held = vif.wvalid && !vif.wready;
    ar_held = vif.arvalid && !vif.arready;
    aw_payload = aw_now;
    w_payload = w_now;
    ar_payload = ar_now;
  endfunction

  local function void check_address(string channel, bit [47:0] address, bit [7:0] length,
                                    bit [2:0] size, bit [1:0] burst);
    if (length != 0 || size != 3'd6 || burst != 2'b01) begin
      violation($sformatf(
                "%s at 0x%0h: len %0d size %0d burst %0d, expected one 64-byte INCR beat",
                channel,
                address,
                length,
                size,
                burst
                ));
    end
    if (address[5:0] != 0) begin
      violation($sformatf("%s address 0x%0h is not line aligned", channel, address));
    end
    if (address >= memory_bytes) begin
      violation(
          $sformatf(
          "%s address 0x%0h beyond the %0d bytes of device memory", channel, address, memory_bytes
          ));
    end
  endfunction

  // a line with a write that has no response takes no further read or write
  local function void order_check(string what, devmem_line_t line);
    if (unanswered_writes.exists(line) && unanswered_writes[line] != 0) begin
      violation($sformatf(
                "%s of line offset 0x%0h issued while an earlier write to it has no response",
                what,
                {
                  line, 6'd0
                }
                ));
    end
  endfunction

  local function void accept_aw();
    devmem_address_t item;
    check_address("AW", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
    order_check("write", vif.awaddr[47:6]);
    item.id = vif.awid;
    item.address = vif.awaddr;
    item.cycle = cycle;
    aw_waiting.push_back(item);
    if (!unanswered_writes.exists(vif.awaddr[47:6])) begin
      unanswered_writes[vif.awaddr[47:6]] = 0;
    end
    unanswered_writes[vif.awaddr[47:6]]++;
  endfunction

  local function void accept_w();
    devmem_wbeat_t item;
    if (!vif.wlast) begin
      violation("W beat without wlast; every write is one beat");
    end
    item.data = vif.wdata;
    item.strobes = vif.wstrb;
    item.last = vif.wlast;
    item.poison = vif.wuser[0];
    item.cycle = cycle;
    w_waiting.push_back(item);
  endfunction

  // held writes of a line answer from the next cycle on
  function void release_writes(devmem_line_t line);
    write_hold.delete(line);
    foreach (writes[index]) begin
      if (writes[index].line == line && writes[index].ready > cycle) begin
        writes[index].ready = cycle + 1;
      end
    end
  endfunction

  function bit write_waiting(devmem_line_t line);
    foreach (writes[index]) begin
      if (writes[index].line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // W beats pair with AW in order; the response clock starts at the later handshake
  local function void pair_writes();
    devmem_address_t address;
    devmem_wbeat_t   beat;
    devmem_pending_t write;
    devmem_event_t   item;
    longint unsigned start;
    while (aw_waiting.size() != 0 && w_waiting.size() != 0) begin
      address = aw_waiting.pop_front();
      beat = w_waiting.pop_front();
      start = address.cycle > beat.cycle ? address.cycle : beat.cycle;
      write.id = address.id;
      write.line = address.address[47:6];
      write.accepted = start;
      write.ready = start + write_latency - 1 + extra_delay();
      if (write_hold.exists(write.line)) begin
        write.ready = '1;
      end
      write.data = beat.data;
      write.strobes = beat.strobes;
      write.poison = beat.poison;
      write.response = take_error(write.line, 1'b1);
      if (beat.strobes != '1) begin
        partial_writes++;
        if (!explained(write.line, beat.strobes)) begin
          violation($sformatf(
                    "write of line offset 0x%0h with strobes %h and no known reason",
                    {
                      write.line, 6'd0
                    },
                    beat.strobes
                    ));
        end
      end
      if (beat.poison) begin
        poisoned_writes++;
      end
      writes.push_back(write);
      write_count++;
      item = make_event(DEVMEM_WRITE_ISSUED, write.id, write.line);
      item.data = write.data;
      item.strobes = write.strobes;
      item.poison = write.poison;
      notify(item);
    end
  endfunction

  local function bit explained(devmem_line_t line, bit [63:0] strobes);
    foreach (observers[index]) begin
      if (observers[index].explains_partial(line, strobes)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  local function void accept_ar();
    devmem_pending_t read;
    devmem_event_t   item;
    check_address("AR", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
    order_check("read", vif.araddr[47:6]);
    read.id = vif.arid;
    read.line = vif.araddr[47:6];
    read.accepted = cycle;
    read.ready = cycle + read_latency - 1 + extra_delay();
    reads.push_back(read);
    read_count++;
    notify(make_event(DEVMEM_READ_ISSUED, read.id, read.line));
  endfunction

  local function int unsigned extra_delay();
    if (extra_max == 0 || !random.percent(extra_percent)) begin
      return 0;
    end
    return random.range(1, extra_max);
  endfunction

  // among responses that are due, the oldest of each ID may leave, in random order across IDs
  local function int pick(ref devmem_pending_t queue[$]);
    int candidates[$];
    bit seen[bit [5:0]];
    foreach (queue[index]) begin
      if (!fault_same_id_reorder && seen.exists(queue[index].id)) begin
        continue;
      end
      seen[queue[index].id] = 1'b1;
      if (queue[index].ready <= cycle) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    if (!reorder && !fault_same_id_reorder) begin
      return candidates[0];
    end
    return candidates[random.below(candidates.size())];
  endfunction

  // an older transfer still waits, so this one overtakes it
  local function void count_overtake(int chosen);
    if (chosen > 0) begin
      overtakes++;
    end
  endfunction

  // the write takes effect in memory as its response is presented
  local function void start_b();
    int chosen;
    devmem_event_t item;
    chosen = pick(writes);
    if (chosen < 0) begin
      return;
    end
    count_overtake(chosen);
    b_current = writes[chosen];
    writes.delete(chosen);
    b_busy = 1'b1;
    item = make_event(DEVMEM_WRITE_DONE, b_current.id, b_current.line);
    item.data = b_current.data;
    item.strobes = b_current.strobes;
    item.poison = b_current.poison;
    item.response = b_current.response;
    item.applied = b_current.response == RESP_OKAY || apply_failed_writes;
    if (trace) begin
      $display("devmem %0d: write line 0x%0h strobes 0x%0h response %0d bytes 0-7 %h",
               sea_tb_report::cycle, b_current.line, b_current.strobes, b_current.response,
               b_current.data[63:0]);
    end
    if (item.applied) begin
      write_line(b_current.line, b_current.data, b_current.strobes, b_current.poison);
    end else begin
      error_responses++;
    end
    notify(item);
  endfunction

  local function void finish_b();
    b_busy = 1'b0;
    if (unanswered_writes.exists(b_current.line) && unanswered_writes[b_current.line] != 0) begin
      unanswered_writes[b_current.line]--;
      if (unanswered_writes[b_current.line] == 0) begin
        unanswered_writes.delete(b_current.line);
      end
    end
  endfunction

  // the read samples memory as its data is presented
  local function void start_r();
    int chosen;
    devmem_event_t item;
    chosen = pick(reads);
    if (chosen < 0) begin
      return;
    end
    count_overtake(chosen);
    r_current = reads[chosen];
    reads.delete(chosen);
    r_busy = 1'b1;
    r_current.response = take_error(r_current.line, 1'b0);
    if (r_current.response != RESP_OKAY) begin
      error_responses++;
      r_current.data   = random.line_data();
      r_current.poison = 1'b0;
    end else begin
      r_current.data   = read_line(r_current.line);
      r_current.poison = line_poisoned(r_current.line);
      if (read_poison.exists(r_current.line) && read_poison[r_current.line] != 0) begin
        read_poison[r_current.line]--;
        r_current.poison = 1'b1;
      end
    end
    if (r_current.poison) begin
      poisoned_reads++;
    end
    if (trace) begin
      $display("devmem %0d: read line 0x%0h response %0d bytes 0-7 %h", sea_tb_report::cycle,
               r_current.line, r_current.response, r_current.data[63:0]);
    end
    item = make_event(DEVMEM_READ_DONE, r_current.id, r_current.line);
    item.data = r_current.data;
    item.poison = r_current.poison;
    item.response = r_current.response;
    notify(item);
  endfunction

  function void final_report();
    void'(sea_tb_report::check(
        idle(),
        name,
        $sformatf(
            "%0d reads and %0d writes unanswered at the end",
            reads.size() + r_busy,
            writes.size() + b_busy + aw_waiting.size())
    ));
  endfunction

  function string statistics();
    return $sformatf(
        {
          "reads %0d, writes %0d (%0d partial, %0d poisoned), poisoned reads %0d, ",
          "error responses %0d, overtakes %0d, most outstanding %0d, violations %0d"
        },
        read_count,
        write_count,
        partial_writes,
        poisoned_writes,
        poisoned_reads,
        error_responses,
        overtakes,
        outstanding_max,
        violations
    );
  endfunction

endclass
