typedef bit [LINE_ADDR_W-1:0] line_t;
typedef bit [LINE_W-1:0] line_data_t;
typedef bit [LINE_BYTES-1:0] line_mask_t;

// device memory image with byte strobes and a poison bit per line
class sea_devmem_image;
  line_data_t data[line_t];
  bit poison[line_t];

  function line_data_t read(line_t line);
    return data.exists(line) ? data[line] : '0;
  endfunction

  function bit poisoned(line_t line);
    return poison.exists(line) ? poison[line] : 1'b0;
  endfunction

  function void write(line_t line, line_data_t value, line_mask_t mask, bit user);
    line_data_t merged = read(line);
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (mask[i]) merged[8*i+:8] = value[8*i+:8];
    end
    data[line] = merged;
    if (user) poison[line] = 1'b1;
    else if (mask == '1) poison[line] = 1'b0;
  endfunction

  function void clear();
    data.delete();
    poison.delete();
  endfunction
endclass

// device memory slave: random ready and latency, responses in any order across IDs,
// writes take effect at their write response so a broken order shows in memory
class sea_devmem_slave;
  typedef struct {
    bit [DEV_AXI_ID_W-1:0] id;
    line_t                 line;
    line_data_t            data;
    line_mask_t            strb;
    bit                    user;
    longint                due;
  } write_t;

  typedef struct {
    bit [DEV_AXI_ID_W-1:0] id;
    line_t                 line;
    longint                due;
  } read_t;

  virtual sea_devmem_tb_if vif;
  sea_devmem_image memory;
  longint cycle;

  int ready_percent = 80;
  int min_delay = 2;
  int max_delay = 40;
  bit block_aw;
  bit [1:0] read_resp[line_t];
  bit [1:0] write_resp[line_t];
  bit read_poison[line_t];

  bit [DEV_AXI_ID_W-1:0] aw_ids[$];
  line_t aw_lines[$];
  write_t w_beats[$];
  write_t writes[$];
  read_t reads[$];
  bit b_busy;
  write_t b_cur;
  bit r_busy;
  read_t r_cur;

  // logs for the tests
  line_t write_log[$];
  line_t read_log[$];
  longint write_done_cycle[$];
  int same_line_in_flight;

  function new(virtual sea_devmem_tb_if vif);
    this.vif = vif;
    memory   = new();
  endfunction

  function void reset();
    aw_ids.delete();
    aw_lines.delete();
    w_beats.delete();
    writes.delete();
    reads.delete();
    b_busy   = 0;
    r_busy   = 0;
    block_aw = 0;
    read_resp.delete();
    write_resp.delete();
    read_poison.delete();
    write_log.delete();
    read_log.delete();
    write_done_cycle.delete();
    same_line_in_flight = 0;
    ready_percent = 80;
    min_delay = 2;
    max_delay = 40;
  endfunction

  function int delay();
    return min_delay + int'($urandom_range(max_delay - min_delay));
  endfunction

  task run();
    vif.awready = 0;
    vif.wready  = 0;
    vif.arready = 0;
    vif.bvalid  = 0;
    vif.rvalid  = 0;
    forever begin
      @(negedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        b_busy = 0;
        r_busy = 0;
        vif.bvalid = 0;
        vif.rvalid = 0;
        continue;
      end
      drive();
      #1;
      sample ();
    end
  endtask

  function void drive();
    int pick;
    vif.awready = !block_aw && ($urandom_range(99) < ready_percent);
    vif.wready  = ($urandom_range(99) < ready_percent);
    vif.arready = ($urandom_range(99) < ready_percent);
    if (!b_busy) begin
      int eligible[$];
      foreach (writes[i]) if (writes[i].due <= cycle) eligible.push_back(i);
      if (eligible.size() != 0) begin
        pick  = eligible[$urandom_range(eligible.size()-1)];
        b_cur = writes[pick];
        writes.delete(pick);
        b_busy = 1;
      end
    end
    vif.bvalid = b_busy;
    vif.bid = b_cur.id;
    vif.bresp = axi_resp_e'(write_resp.exists(b_cur.line) ? write_resp[b_cur.line] : 2'b00);
    if (!r_busy) begin
      int eligible[$];
      foreach (reads[i]) if (reads[i].due <= cycle) eligible.push_back(i);
      if (eligible.size() != 0) begin
        pick  = eligible[$urandom_range(eligible.size()-1)];
        r_cur = reads[pick];
        reads.delete(pick);
        r_busy = 1;
        vif.rdata = memory.read(r_cur.line);
        vif.ruser = memory.poisoned(r_cur.line) ||
            (read_poison.exists(r_cur.line) && read_poison[r_cur.line]);
        vif.rresp = axi_resp_e'(read_resp.exists(r_cur.line) ? read_resp[r_cur.line] : 2'b00);
      end
    end
    vif.rvalid = r_busy;
    vif.rid = r_cur.id;
    vif.rlast = 1'b1;
  endfunction

  function void sample ();
    if (vif.awvalid && vif.awready) begin
      aw_ids.push_back(vif.awid);
      aw_lines.push_back(vif.awaddr[ADDR_W-1:LINE_OFF_W]);
      if (vif.awlen != 0 || vif.awsize != 3'd6 || vif.awburst != 2'b01 || vif.awaddr[5:0] != 0)
        $error("slave: malformed AW");
    end
    if (vif.wvalid && vif.wready) begin
      write_t beat;
      beat.data = vif.wdata;
      beat.strb = vif.wstrb;
      beat.user = vif.wuser[0];
      if (!vif.wlast) $error("slave: W without WLAST");
      w_beats.push_back(beat);
    end
    while (aw_ids.size() != 0 && w_beats.size() != 0) begin
      write_t item = w_beats.pop_front();
      item.id   = aw_ids.pop_front();
      item.line = aw_lines.pop_front();
      item.due  = cycle + delay();
      foreach (writes[i]) if (writes[i].line == item.line) same_line_in_flight++;
      if (b_busy && b_cur.line == item.line) same_line_in_flight++;
      writes.push_back(item);
    end
    if (vif.bvalid && vif.bready) begin
      memory.write(b_cur.line, b_cur.data, b_cur.strb, b_cur.user);
      write_log.push_back(b_cur.line);
      write_done_cycle.push_back(cycle);
      b_busy = 0;
    end
    if (vif.arvalid && vif.arready) begin
      read_t item;
      item.id   = vif.arid;
      item.line = vif.araddr[ADDR_W-1:LINE_OFF_W];
      item.due  = cycle + delay();
      if (vif.arlen != 0 || vif.arsize != 3'd6 || vif.arburst != 2'b01 || vif.araddr[5:0] != 0)
        $error("slave: malformed AR");
      read_log.push_back(item.line);
      reads.push_back(item);
    end
    if (vif.rvalid && vif.rready) r_busy = 0;
  endfunction

  function bit idle();
    return writes.size() == 0 && reads.size() == 0 && !b_busy && !r_busy &&
        aw_ids.size() == 0 && w_beats.size() == 0;
  endfunction
endclass

// stand-in for one bank: device misses, victim writes and their cancel, flip line
// operations answered with a writeback of the lines it holds dirty, bias lookups
class sea_devmem_bank_stub;
  typedef struct {
    line_t               line;
    bit [MSHR_IDX_W-1:0] mshr;
  } read_t;

  typedef struct {
    line_t                 line;
    bit [VICTIM_IDX_W-1:0] victim;
    line_data_t            data;
    bit                    poison;
  } victim_write_t;

  typedef struct {
    line_t   line;
    op_src_e source;
    int      victim;
    longint  due;
  } op_t;

  int index;
  virtual sea_devmem_tb_if tb;
  virtual sea_devmem_bank_if dev;
  virtual sea_bank_op_if ops;
  virtual sea_bias_bank_if bias;
  longint cycle;

  int op_ready_percent = 70;

  // misses
  read_t reads[$];
  line_data_t fill_data[int];
  bit fill_poison[int];
  int fill_beats[int];
  int unsigned fill_ready_percent = 100;

  // victim writes
  victim_write_t writes[$];
  bit write_beat;
  bit victim_busy[VICTIMS_PER_BANK];
  bit victim_for_op[VICTIMS_PER_BANK];
  line_t victim_line[VICTIMS_PER_BANK];
  bit victim_done[VICTIMS_PER_BANK];
  bit victim_cancelled[VICTIMS_PER_BANK];
  longint victim_done_cycle[VICTIMS_PER_BANK];
  longint victim_accept_cycle[VICTIMS_PER_BANK];
  int cancel_next = -1;
  int unexpected_done;

  // line operations and the dirty lines they write back
  line_data_t dirty[line_t];
  op_t pending_ops[$];
  line_op_t ops_seen[$];

  // bias lookups
  read_t lookups[$];
  bit answered[int];
  bit answer_device[int];
  bit mark_seen;
  bit mark_before;
  longint mark_clear_cycle;

  // the scoreboard sees each victim write as it is accepted, unless told it already has
  sea_devmem_image expected;
  bit expected_has[line_t];

  function new(int index, virtual sea_devmem_tb_if tb, virtual sea_devmem_bank_if dev,
               virtual sea_bank_op_if ops, virtual sea_bias_bank_if bias,
               sea_devmem_image expected);
    this.index = index;
    this.tb = tb;
    this.dev = dev;
    this.ops = ops;
    this.bias = bias;
    this.expected = expected;
  endfunction

  function void reset();
    reads.delete();
    fill_data.delete();
    fill_poison.delete();
    fill_beats.delete();
    writes.delete();
    write_beat = 0;
    foreach (victim_busy[i]) begin
      victim_busy[i] = 0;
      victim_for_op[i] = 0;
      victim_done[i] = 0;
      victim_cancelled[i] = 0;
    end
    cancel_next = -1;
    unexpected_done = 0;
    dirty.delete();
    expected_has.delete();
    pending_ops.delete();
    ops_seen.delete();
    lookups.delete();
    answered.delete();
    answer_device.delete();
    mark_seen = 0;
    mark_before = 0;
    mark_clear_cycle = 0;
    op_ready_percent = 70;
  endfunction

  function int free_victim();
    for (int v = 0; v < VICTIMS_PER_BANK; v++) if (!victim_busy[v]) return v;
    return -1;
  endfunction

  // queue a victim write, returns its victim index or -1 when all are busy
  function int write_victim(line_t line, line_data_t data, bit poison);
    victim_write_t item;
    int v = free_victim();
    if (v < 0) return -1;
    victim_busy[v] = 1;
    victim_for_op[v] = 0;
    victim_line[v] = line;
    victim_done[v] = 0;
    victim_cancelled[v] = 0;
    item.line = line;
    item.victim = VICTIM_IDX_W'(v);
    item.data = data;
    item.poison = poison;
    writes.push_back(item);
    return v;
  endfunction

  task run();
    dev.rd_valid = 0;
    dev.fill_ready = 0;
    dev.wr_valid = 0;
    dev.cancel_valid = 0;
    ops.ready = 0;
    ops.done = 0;
    bias.lookup_valid = 0;
    forever begin
      @(negedge tb.clk);
      cycle++;
      if (!tb.rst_n) begin
        dev.rd_valid = 0;
        dev.fill_ready = 0;
        dev.wr_valid = 0;
        dev.cancel_valid = 0;
        ops.ready = 0;
        ops.done = 0;
        bias.lookup_valid = 0;
        continue;
      end
      drive();
      #1;
      sample ();
    end
  endtask

  function void drive();
    // fill beats
    dev.fill_ready = $urandom_range(99) < fill_ready_percent;

    // miss reads
    dev.rd_valid = reads.size() != 0;
    if (reads.size() != 0) begin
      dev.rd_line = reads[0].line;
      dev.rd_mshr = reads[0].mshr;
    end

    // victim beats
    dev.wr_valid = writes.size() != 0;
    if (writes.size() != 0) begin
      dev.wr_line   = writes[0].line;
      dev.wr_victim = writes[0].victim;
      dev.wr_beat   = write_beat;
      dev.wr_poison = writes[0].poison;
      dev.wr_data   = write_beat ? writes[0].data[BEAT_W+:BEAT_W] : writes[0].data[BEAT_W-1:0];
    end

    // cancel
    dev.cancel_valid = cancel_next >= 0;
    dev.cancel_victim = VICTIM_IDX_W'(cancel_next < 0 ? 0 : cancel_next);
    cancel_next = -1;

    // lookups
    bias.lookup_valid = lookups.size() != 0;
    if (lookups.size() != 0) begin
      bias.lookup_line = lookups[0].line;
      bias.lookup_mshr = lookups[0].mshr;
    end

    // line operations, one done a cycle
    // a bank without a free victim entry replays the operation, here it waits
    ops.ready = ($urandom_range(99) < op_ready_percent) && free_victim() >= 0;
    ops.done  = 0;
    foreach (pending_ops[i]) begin
      bit complete;
      if (pending_ops[i].victim >= 0) complete = victim_done[pending_ops[i].victim];
      else complete = pending_ops[i].due <= cycle;
      if (complete) begin
        ops.done = 1;
        ops.done_source = pending_ops[i].source;
        ops.done_error = 0;
        if (pending_ops[i].victim >= 0) begin
          victim_busy[pending_ops[i].victim]   = 0;
          victim_for_op[pending_ops[i].victim] = 0;
        end
        pending_ops.delete(i);
        break;
      end
    end
  endfunction

  function void sample ();
    if (dev.rd_valid && dev.rd_ready) void'(reads.pop_front());

    if (dev.wr_valid && dev.wr_ready) begin
      if (write_beat) begin
        victim_write_t item = writes.pop_front();
        // the write takes its place in the line's order here
        if (!expected_has.exists(item.line)) expected.write(item.line, item.data, '1, item.poison);
        victim_accept_cycle[item.victim] = cycle;
      end
      write_beat = !write_beat;
    end

    if (dev.wr_done) begin
      int v = int'(dev.wr_done_victim);
      if (!victim_busy[v] || victim_done[v]) unexpected_done++;
      victim_done[v] = 1;
      victim_cancelled[v] = dev.wr_done_cancelled;
      victim_done_cycle[v] = cycle;
      if (!victim_for_op[v]) victim_busy[v] = 0;
    end

    if (dev.fill_valid && dev.fill_ready) begin
      int m = int'(dev.fill_mshr);
      if (!fill_beats.exists(m)) fill_beats[m] = 0;
      if (!fill_data.exists(m)) fill_data[m] = '0;
      if (int'(dev.fill_beat) != fill_beats[m]) $error("bank %0d: fill beat out of order", index);
      if (dev.fill_beat) fill_data[m][BEAT_W+:BEAT_W] = dev.fill_data;
      else fill_data[m][BEAT_W-1:0] = dev.fill_data;
      fill_poison[m] = dev.fill_poison;
      fill_beats[m]++;
    end

    if (bias.lookup_valid && bias.lookup_ready) void'(lookups.pop_front());
    if (bias.answer_valid) begin
      answered[int'(bias.answer_mshr)] = 1;
      answer_device[int'(bias.answer_mshr)] = bias.answer_device;
    end
    if (bias.mark_valid != '0) mark_seen = 1;
    if (mark_before && bias.mark_valid == '0) mark_clear_cycle = cycle;
    mark_before = bias.mark_valid != '0;

    // a clean-invalidate writes a dirty line back before its done
    if (ops.valid && ops.ready) begin
      op_t item;
      ops_seen.push_back(ops.op);
      item.line = ops.op.line;
      item.source = ops.op.source;
      item.victim = -1;
      item.due = cycle + 1 + $urandom_range(4);
      if (dirty.exists(ops.op.line)) begin
        item.victim = write_victim(ops.op.line, dirty[ops.op.line], 1'b0);
        if (item.victim < 0) $error("bank %0d: no victim entry for a flush", index);
        else begin
          victim_for_op[item.victim] = 1;
          dirty.delete(ops.op.line);
        end
      end
      pending_ops.push_back(item);
    end
  endfunction
endclass

// stand-in for the host agent and the home's side of host requests
class sea_devmem_host_stub;
  typedef struct {
    h2d_req_op_e         op;
    bit [HOST_TAG_W-1:0] tag;
    line_t               line;
    line_data_t          data;
    line_mask_t          mask;
    bit                  poison;
    bit                  data_first;
  } request_t;

  typedef struct {
    bit [HOST_TAG_W-1:0] tag;
    bit                  beat;
    bit [BEAT_W/8-1:0]   mask;
    bit [BEAT_W-1:0]     data;
    bit                  poison;
  } beat_t;

  virtual sea_devmem_tb_if tb;
  virtual sea_hostmem_if host;
  longint cycle;

  int credits;
  int rsp_ready_percent = 80;
  int data_ready_percent = 80;
  int acquire_ready_percent = 80;
  bit grant_now;

  request_t requests[$];
  beat_t beats[$];
  bit tag_busy[HOST_TAGS];
  d2h_rsp_op_e rsp_op[int];
  longint rsp_cycle[int];
  longint sent_cycle[int];
  line_data_t read_data[int];
  bit read_poison[int];
  int read_beats[int];
  int grant_acks;
  line_t acquire_lines[$];
  longint acquire_cycle;
  int unexpected;

  function new(virtual sea_devmem_tb_if tb, virtual sea_hostmem_if host);
    this.tb   = tb;
    this.host = host;
  endfunction

  function void reset();
    credits = H2D_REQ_CREDITS;
    requests.delete();
    beats.delete();
    foreach (tag_busy[i]) tag_busy[i] = 0;
    rsp_op.delete();
    rsp_cycle.delete();
    sent_cycle.delete();
    read_data.delete();
    read_poison.delete();
    read_beats.delete();
    grant_acks = 0;
    acquire_lines.delete();
    unexpected = 0;
    grant_now = 0;
    rsp_ready_percent = 80;
    data_ready_percent = 80;
    acquire_ready_percent = 80;
  endfunction

  function int free_tag();
    for (int t = 0; t < HOST_TAGS; t++) if (!tag_busy[t]) return t;
    return -1;
  endfunction

  function int send(h2d_req_op_e op, line_t line, line_data_t data = '0, line_mask_t mask = '0,
                    bit poison = 0);
    request_t item;
    int t = free_tag();
    if (t < 0) $fatal(1, "host stub: no free tag");
    tag_busy[t] = 1;
    rsp_op.delete(t);
    read_beats.delete(t);
    item.op = op;
    item.tag = HOST_TAG_W'(t);
    item.line = line;
    item.data = data;
    item.mask = mask;
    item.poison = poison;
    item.data_first = $urandom_range(1);
    requests.push_back(item);
    return t;
  endfunction

  function bit answered(int tag);
    return rsp_op.exists(tag) && (rsp_op[tag] != DRSP_HOST_RD_DATA || read_beats[tag] == 2);
  endfunction

  task run();
    host.req_valid = 0;
    host.wdata_valid = 0;
    host.rsp_ready = 0;
    host.rdata_ready = 0;
    host.acquire_ready = 0;
    host.bias_grant = 0;
    forever begin
      @(negedge tb.clk);
      cycle++;
      if (!tb.rst_n) begin
        host.req_valid   = 0;
        host.wdata_valid = 0;
        host.bias_grant  = 0;
        continue;
      end
      drive();
      #1;
      sample ();
    end
  endtask

  function void queue_beats(request_t item);
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      beat_t beat;
      beat.tag = item.tag;
      beat.beat = b[0];
      beat.mask = item.mask[b*(BEAT_W/8)+:BEAT_W/8];
      beat.data = item.data[b*BEAT_W+:BEAT_W];
      beat.poison = item.poison;
      beats.push_back(beat);
    end
  endfunction

  function void drive();
    host.req_valid = 0;
    if (requests.size() != 0 && credits > 0) begin
      request_t item = requests.pop_front();
      host.req_valid = 1;
      host.req.op = item.op;
      host.req.tag = item.tag;
      host.req.line = item.line;
      credits--;
      sent_cycle[int'(item.tag)] = cycle;
      if (item.op == HREQ_WR) queue_beats(item);
    end
    host.wdata_valid = 0;
    if (beats.size() != 0) begin
      beat_t beat = beats.pop_front();
      host.wdata_valid = 1;
      host.wdata_tag = beat.tag;
      host.wdata_beat = beat.beat;
      host.wdata_mask = beat.mask;
      host.wdata = beat.data;
      host.wdata_poison = beat.poison;
    end
    host.rsp_ready = ($urandom_range(99) < rsp_ready_percent);
    host.rdata_ready = ($urandom_range(99) < data_ready_percent);
    host.acquire_ready = ($urandom_range(99) < acquire_ready_percent);
    host.bias_grant = grant_now;
    grant_now = 0;
  endfunction

  function void sample ();
    if (host.req_free) begin
      credits++;
      if (credits > H2D_REQ_CREDITS) unexpected++;
    end
    if (host.rsp_valid && host.rsp_ready) begin
      int t = int'(host.rsp.tag);
      if (host.rsp.op == DRSP_BIAS_GRANT_ACK) begin
        grant_acks++;
        if (host.rsp.tag != 0) unexpected++;
      end else begin
        if (!tag_busy[t] || rsp_op.exists(t)) unexpected++;
        rsp_op[t] = host.rsp.op;
        rsp_cycle[t] = cycle;
        if (host.rsp.op == DRSP_HOST_WR_ACK) tag_busy[t] = 0;
        if (host.rsp.op == DRSP_HOST_RD_DATA && read_beats.exists(t) && read_beats[t] == 2)
          tag_busy[t] = 0;
      end
    end
    if (host.rdata_valid && host.rdata_ready) begin
      int t = int'(host.rdata.tag);
      if (host.rdata.kind != DDATA_HOST_RD) unexpected++;
      if (!read_beats.exists(t)) begin
        read_beats[t]  = 0;
        read_data[t]   = '0;
        read_poison[t] = 0;
      end
      if (int'(host.rdata.beat) != read_beats[t]) unexpected++;
      read_data[t][int'(host.rdata.beat)*BEAT_W+:BEAT_W] = host.rdata.data;
      read_poison[t] |= host.rdata.poison;
      read_beats[t]++;
      if (read_beats[t] == 2 && rsp_op.exists(t)) tag_busy[t] = 0;
    end
    if (host.acquire_valid && host.acquire_ready) begin
      acquire_lines.push_back(host.acquire_line);
      acquire_cycle = cycle;
    end
  endfunction
endclass
