localparam longint TIME_INFINITE = 64'sh3fff_ffff_ffff_ffff;
localparam int PORT_INITIAL = -2;
localparam int PORT_PEER = -1;

// initial memory image, supplied by the host memory model
virtual class sea_mem_source;
  pure virtual function logic [LINE_W-1:0] initial_line(logic [LINE_ADDR_W-1:0] line);
endclass

// one operation in the global order: a write, or a read being checked
class sea_mem_op;
  static int unsigned next_serial;
  int unsigned serial;
  int port;
  logic [LINE_ADDR_W-1:0] line;
  longint issue_cycle;
  longint accept_cycle;
  longint complete_cycle;
  bit pending;
  bit optional;
  bit value_known;
  bit any_value;
  bit allowed_bytes[longint unsigned][int unsigned];
  bit is_write;
  sea_axi_item item;
  longint unsigned addrs[$];

  function new(int port, logic [LINE_ADDR_W-1:0] line, longint issue_cycle);
    serial = next_serial++;
    this.port = port;
    this.line = line;
    this.issue_cycle = issue_cycle;
    accept_cycle = -1;
    complete_cycle = -1;
    pending = 1'b1;
    value_known = 1'b1;
  endfunction

  function longint done_time();
    return pending ? TIME_INFINITE : complete_cycle;
  endfunction

  function longint accept_time();
    return accept_cycle < 0 ? TIME_INFINITE : accept_cycle;
  endfunction
endclass

class sea_byte_write;
  sea_mem_op op;
  byte unsigned value;

  function new(sea_mem_op op, byte unsigned value);
    this.op = op;
    this.value = value;
  endfunction
endclass

// every write to one byte address still visible to some read
class sea_byte_history;
  sea_byte_write writes[$];
endclass

// a load check that waits for an atomic's result
class sea_deferred_check;
  sea_mem_op op;
  longint unsigned addr;
  byte unsigned value;
  string what;
endclass

// transaction-level memory model: global write order per byte, checks every value read
class sea_ref_model extends sea_mem_observer;
  sea_mem_source source;
  bit enabled = 1'b1;
  bit final_phase;
  logic [PAGE_W-1:0] window_base;
  logic [PAGE_W-1:0] window_limit;

  sea_byte_history history[longint unsigned];
  bit line_known[logic [LINE_ADDR_W-1:0]];
  bit line_poisoned[logic [LINE_ADDR_W-1:0]];
  longint line_cleaned[logic [LINE_ADDR_W-1:0]];
  sea_mem_op in_flight[int unsigned];
  sea_mem_op op_of_item[int unsigned];
  sea_deferred_check deferred[$];
  byte unsigned final_value[longint unsigned];
  int unsigned amo_reads[longint unsigned][longint unsigned];
  int unsigned word_writes[longint unsigned][longint unsigned];
  bit word_mixed[longint unsigned];

  longint unsigned loads_checked;
  longint unsigned bytes_checked;
  longint unsigned atomics_checked;
  longint unsigned peer_loads_checked;
  longint unsigned writebacks_checked;
  longint unsigned aborted_atomics;
  int unsigned completions_since_prune;
  longint writeback_window = 64;
  longint horizon_cache = -1;
  bit peer_final_lines[logic [LINE_ADDR_W-1:0]];

  function new();
    super.new();
  endfunction

  function longint unsigned word_key(longint unsigned addr, bit wide);
    return {addr[62:0], wide};
  endfunction

  function bit in_window(logic [AXI_ADDR_W-1:0] addr);
    logic [PAGE_W-1:0] page;
    page = addr[AXI_ADDR_W-1:PAGE_OFF_W];
    return page >= window_base && page < window_limit;
  endfunction

  // lines enter the model with the host memory's initial image
  function void init_line(logic [LINE_ADDR_W-1:0] line);
    logic [LINE_W-1:0] data;
    sea_mem_op op;
    if (line_known.exists(line)) begin
      return;
    end
    line_known[line] = 1'b1;
    data = source != null ? source.initial_line(line) : '0;
    op = new(PORT_INITIAL, line, -1);
    op.pending = 1'b0;
    op.complete_cycle = -1;
    op.accept_cycle = -1;
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      sea_byte_write entry;
      entry = new(op, data[i*8+:8]);
      history[{line, 6'(i)}] = new();
      history[{line, 6'(i)}].writes.push_back(entry);
    end
    for (int unsigned w = 0; w < LINE_BYTES; w += 4) begin
      word_writes[word_key({line, 6'(w)}, 1'b0)][longint'(data[w*8+:32])]++;
      if (w % 8 == 0) begin
        word_writes[word_key({line, 6'(w)}, 1'b1)][longint'(data[w*8+:64])]++;
      end
    end
  endfunction

  // a happens before b in the global order; both touch the byte being judged
  function bit precedes(sea_mem_op a, sea_mem_op b);
    longint margin;
    if (a.port == PORT_INITIAL) begin
      return 1'b1;
    end
    if (b.port == PORT_INITIAL) begin
      return 1'b0;
    end
    margin = (a.port < 0 || b.port < 0) ? 1 : 0;
    if (a.done_time() != TIME_INFINITE && a.done_time() + margin < b.issue_cycle) begin
      return 1'b1;
    end

    // one port's requests to a line in address handshake order, the write first in a tie
    if (a.port >= 0 && a.port == b.port) begin
      if (a.issue_cycle < b.issue_cycle) begin
        return 1'b1;
      end
      if (a.issue_cycle == b.issue_cycle && a.is_write && !b.is_write) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // 1 explained, 0 not, 2 not yet decidable (an atomic result is unknown)
  function int check_byte(longint unsigned addr, byte unsigned value, sea_mem_op load);
    sea_byte_history entries;
    bit unknown;
    if (!history.exists(addr)) begin
      return 0;
    end
    entries = history[addr];
    unknown = 1'b0;
    foreach (entries.writes[i]) begin
      sea_mem_op write;
      bit superseded;
      write = entries.writes[i].op;
      if (write.value_known && !write.any_value && entries.writes[i].value != value) begin
        continue;
      end
      if (write.any_value && write.allowed_bytes.exists(
              addr
          ) && !write.allowed_bytes[addr].exists(
              int'(value)
          )) begin
        continue;
      end
      if (write == load || precedes(load, write)) begin
        continue;
      end
      superseded = 1'b0;
      foreach (entries.writes[j]) begin
        sea_mem_op later;
        later = entries.writes[j].op;
        if (j == i || later == load || later.optional) begin
          continue;
        end
        if (precedes(write, later) && precedes(later, load)) begin
          superseded = 1'b1;
          break;
        end
      end
      if (superseded) begin
        continue;
      end
      if (!write.value_known) begin
        unknown = 1'b1;
        continue;
      end
      return 1;
    end
    return unknown ? 2 : 0;
  endfunction

  // values of the byte current at some instant of an operation; 1 when one of them is unknown
  function bit visible_values(longint unsigned addr, sea_mem_op load, ref byte unsigned values[$]);
    sea_byte_history entries;
    values.delete();
    if (!history.exists(addr)) begin
      return 1'b1;
    end
    entries = history[addr];
    foreach (entries.writes[i]) begin
      sea_mem_op write;
      bit superseded;
      bit seen;
      write = entries.writes[i].op;
      if (write == load || precedes(load, write)) begin
        continue;
      end
      superseded = 1'b0;
      foreach (entries.writes[j]) begin
        sea_mem_op later;
        later = entries.writes[j].op;
        if (j == i || later == load || later.optional) begin
          continue;
        end
        if (precedes(write, later) && precedes(later, load)) begin
          superseded = 1'b1;
          break;
        end
      end
      if (superseded) begin
        continue;
      end
      if (!write.value_known || write.any_value) begin
        return 1'b1;
      end
      seen = 1'b0;
      foreach (values[v]) begin
        seen |= values[v] == entries.writes[i].value;
      end
      if (!seen) begin
        values.push_back(entries.writes[i].value);
      end
    end
    return 1'b0;
  endfunction

  function string candidates(longint unsigned addr, sea_mem_op load);
    string text;
    text = "";
    if (!history.exists(addr)) begin
      return "no history";
    end
    foreach (history[addr].writes[i]) begin
      sea_mem_op op;
      op = history[addr].writes[i].op;
      text = {
        text,
        $sformatf(
            " [op%0d port %0d value %02h issue %0d accept %0d done %0d%s%s]",
            op.serial,
            op.port,
            history[addr].writes[i].value,
            op.issue_cycle,
            op.accept_cycle,
            op.complete_cycle,
            op.pending ? " pending" : "",
            op.value_known ? "" : " unknown"
        )
      };
    end
    return text;
  endfunction

  function void judge(longint unsigned addr, byte unsigned value, sea_mem_op load, string what);
    int result;
    bytes_checked++;
    result = check_byte(addr, value, load);
    if (result == 1) begin
      sea_tb_report::passed_check();
    end else if (result == 2) begin
      sea_deferred_check entry;
      entry = new();
      entry.op = load;
      entry.addr = addr;
      entry.value = value;
      entry.what = what;
      deferred.push_back(entry);
    end else begin
      sea_tb_report::error("model", $sformatf(
                           "%s: byte 0x%0h read %02h, issue %0d done %0d, allowed:%s",
                           what,
                           addr,
                           value,
                           load.issue_cycle,
                           load.complete_cycle,
                           candidates(
                               addr, load
                           )
                           ));
    end
    if (final_phase && result == 1) begin
      if (final_value.exists(addr)) begin
        if (final_value[addr] != value) begin
          sea_tb_report::error("model", $sformatf(
                               "%s: final byte 0x%0h read %02h, read earlier as %02h",
                               what,
                               addr,
                               value,
                               final_value[addr]
                               ));
        end
      end else begin
        final_value[addr] = value;
      end
    end
  endfunction

  function void retry_deferred(bit last_chance);
    sea_deferred_check waiting[$];
    waiting = deferred;
    deferred.delete();
    foreach (waiting[i]) begin
      int result;
      result = check_byte(waiting[i].addr, waiting[i].value, waiting[i].op);
      if (result == 1) begin
        sea_tb_report::passed_check();
      end else if (result == 2 && !last_chance) begin
        deferred.push_back(waiting[i]);
      end else begin
        sea_tb_report::error("model", $sformatf(
                             "%s: byte 0x%0h read %02h, issue %0d done %0d, allowed:%s",
                             waiting[i].what,
                             waiting[i].addr,
                             waiting[i].value,
                             waiting[i].op.issue_cycle,
                             waiting[i].op.complete_cycle,
                             candidates(
                                 waiting[i].addr, waiting[i].op
                             )
                             ));
      end
    end
  endfunction

  // responses the specification allows for an item
  function void allowed(sea_axi_item item, ref logic [1:0] list[$]);
    list.delete();
    if (item.allowed_resp.size() != 0) begin
      list = item.allowed_resp;
      return;
    end
    if (item.kind == AXI_HINT && (item.len != 0 || item.size != 3'd5 ||
                                  item.burst != 2'(AXI_BURST_INCR))) begin
      list.push_back(2'(RESP_SLVERR));
      return;
    end
    if (item.kind inside {AXI_READ, AXI_WRITE} && !burst_well_formed(item)) begin
      list.push_back(2'(RESP_SLVERR));
      return;
    end
    if (item.kind == AXI_WRITE && item.opcode > WOP_HINT) begin
      list.push_back(2'(RESP_SLVERR));
      return;
    end
    if (item.kind == AXI_ATOMIC && !atomic_well_formed(item)) begin
      list.push_back(2'(RESP_SLVERR));
      return;
    end

    // a malformed request gets SLVERR whatever its address
    if (!in_window(item.addr) && item.kind != AXI_HINT) begin
      list.push_back(2'(RESP_DECERR));
      return;
    end
    list.push_back(2'(RESP_OKAY));
    if (item.kind != AXI_HINT && poisoned_during(item)) begin
      list.push_back(2'(RESP_SLVERR));
    end
  endfunction

  // the line was poisoned at some instant of the transaction, which then may meet the poison
  function bit poisoned_during(sea_axi_item item);
    logic [LINE_ADDR_W-1:0] line;
    line = item.addr[AXI_ADDR_W-1:LINE_OFF_W];
    if (line_poisoned.exists(line)) begin
      return 1'b1;
    end
    return line_cleaned.exists(
        line
    ) && item.issue_cycle >= 0 && line_cleaned[line] >= item.issue_cycle;
  endfunction

  function void clear_poison(logic [LINE_ADDR_W-1:0] line);
    if (line_poisoned.exists(line)) begin
      line_poisoned.delete(line);
      line_cleaned[line] = longint'(sea_tb_report::cycle);
    end
  endfunction

  function bit burst_well_formed(sea_axi_item item);
    logic [AXI_ADDR_W-1:0] bytes;
    logic [AXI_ADDR_W-1:0] last;
    if (item.size > 3'd5 || !(item.burst inside {2'(AXI_BURST_INCR), 2'(AXI_BURST_WRAP)})) begin
      return 1'b0;
    end
    bytes = AXI_ADDR_W'(1) << item.size;
    if (item.burst == 2'(AXI_BURST_WRAP)) begin
      return item.beats() inside {2, 4, 8, 16} && item.addr % bytes == 0;
    end
    last = (item.addr & ~(bytes - 1)) + AXI_ADDR_W'(item.beats()) * bytes - 1;
    return item.addr[AXI_ADDR_W-1:PAGE_OFF_W] == last[AXI_ADDR_W-1:PAGE_OFF_W];
  endfunction

  function bit atomic_well_formed(sea_axi_item item);
    int unsigned bytes;
    int unsigned lane;
    if (item.len != 0 || !(item.size inside {3'd2, 3'd3}) || item.burst != 2'(AXI_BURST_INCR)) begin
      return 1'b0;
    end
    bytes = item.operand_bytes();
    if (item.addr % bytes != 0) begin
      return 1'b0;
    end
    lane = int'(item.addr % BEAT_BYTES);
    for (int unsigned i = 0; i < bytes; i++) begin
      if (item.wstrb[0][lane+i] !== 1'b1) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function bit resp_ok(logic [1:0] resp, logic [1:0] list[$]);
    foreach (list[i]) begin
      if (resp === list[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit tracked(logic [AXI_ADDR_W-1:0] addr);
    return enabled && in_window(addr);
  endfunction

  // address handshake
  function void issue(sea_axi_item item);
    sea_mem_op op;
    logic [1:0] list[$];
    if (!enabled) begin
      return;
    end
    op = new(item.port, item.addr[AXI_ADDR_W-1:LINE_OFF_W], item.issue_cycle);
    op.item = item;
    op.is_write = item.kind != AXI_READ;
    op_of_item[item.serial] = op;
    in_flight[op.serial] = op;
    if (item.kind == AXI_READ) begin
      op.accept_cycle = item.issue_cycle;
      return;
    end
    allowed(item, list);
    if (item.kind == AXI_HINT || !resp_ok(2'(RESP_OKAY), list) || !tracked(item.addr)) begin
      return;
    end
    if (item.kind == AXI_WRITE) begin
      for (int unsigned k = 0; k < item.beats(); k++) begin
        logic [AXI_ADDR_W-1:0] base;
        logic [AXI_STRB_W-1:0] lanes;
        base  = item.beat_addr(k) & ~AXI_ADDR_W'(BEAT_BYTES - 1);
        lanes = item.beat_lanes(k) & item.wstrb[k];
        for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
          if (lanes[i]) begin
            add_write(base + i, item.wdata[k][i*8+:8], op);
          end
        end
      end
    end else begin
      op.value_known = 1'b0;
      for (int unsigned i = 0; i < item.operand_bytes(); i++) begin
        add_write(item.addr + i, 8'h00, op);
      end
    end
  endfunction

  function void add_write(longint unsigned addr, byte unsigned value, sea_mem_op op);
    sea_byte_write entry;
    init_line(addr[AXI_ADDR_W-1:LINE_OFF_W]);
    entry = new(op, value);
    history[addr].writes.push_back(entry);
    op.addrs.push_back(addr);
    if (op.item == null || op.item.kind != AXI_ATOMIC) begin
      word_mixed[word_key(addr&~longint'(3), 1'b0)] = 1'b1;
      word_mixed[word_key(addr&~longint'(7), 1'b1)] = 1'b1;
    end else if (op.item.size == 3'd2) begin
      word_mixed[word_key(addr&~longint'(7), 1'b1)] = 1'b1;
    end else begin
      word_mixed[word_key(addr&~longint'(3), 1'b0)] = 1'b1;
    end
    if (history[addr].writes.size() >= 6) begin
      prune(addr);
    end
  endfunction

  function void accepted(sea_axi_item item);
    if (!enabled || !op_of_item.exists(item.serial)) begin
      return;
    end
    op_of_item[item.serial].accept_cycle = item.accept_cycle;
  endfunction

  function void remove_op(sea_mem_op op);
    foreach (op.addrs[n]) begin
      sea_byte_history entries;
      entries = history[op.addrs[n]];
      for (int i = entries.writes.size() - 1; i >= 0; i--) begin
        if (entries.writes[i].op == op) begin
          entries.writes.delete(i);
        end
      end
    end
  endfunction

  // a reset drops the transaction; its write may or may not have been performed
  function void abort(sea_axi_item item);
    sea_mem_op op;
    if (!op_of_item.exists(item.serial)) begin
      return;
    end
    op = op_of_item[item.serial];
    op.optional = 1'b1;
    op.pending = 1'b0;
    op.complete_cycle = longint'(sea_tb_report::cycle);
    if (!op.value_known) begin
      abort_atomic(item, op);
    end
    in_flight.delete(op.serial);
    op_of_item.delete(item.serial);
    retry_deferred(1'b0);
  endfunction

  // the sums an aborted fetch-add can have written, byte by byte, from the old values it could
  // have read; with too many combinations every value stays allowed
  function void fetch_add_results(sea_axi_item item, sea_mem_op op, int unsigned bytes,
                                  logic [63:0] operand);
    byte unsigned options[8][$];
    longint unsigned combinations;
    logic [63:0] size_mask;
    size_mask = bytes == 8 ? '1 : 64'h0000_0000_ffff_ffff;
    combinations = 1;
    for (int unsigned i = 0; i < bytes; i++) begin
      if (visible_values(item.addr + i, op, options[i]) || options[i].size() == 0) begin
        return;
      end
      combinations *= options[i].size();
      if (combinations > 4096) begin
        return;
      end
    end
    for (longint unsigned n = 0; n < combinations; n++) begin
      logic [63:0] old_value;
      logic [63:0] sum;
      longint unsigned rest;
      rest = n;
      old_value = '0;
      for (int unsigned i = 0; i < bytes; i++) begin
        old_value[i*8+:8] = options[i][rest%options[i].size()];
        rest /= options[i].size();
      end
      sum = (old_value + operand) & size_mask;
      for (int unsigned i = 0; i < bytes; i++) begin
        op.allowed_bytes[item.addr+i][int'(sum[i*8+:8])] = 1'b1;
      end
    end
  endfunction

  // an atomic cut off by a reset may have been performed, and its line written back or
  // forwarded before the reset: a swap or compare-swap may have written its operand, and a
  // fetch-add one of its possible sums, until a later write supersedes it
  function void abort_atomic(sea_axi_item item, sea_mem_op op);
    int unsigned bytes;
    int unsigned lane;
    logic [63:0] operand;
    longint unsigned key;
    bytes = item.operand_bytes();
    lane = int'(item.addr % BEAT_BYTES);
    operand = '0;
    for (int unsigned i = 0; i < bytes; i++) begin
      operand[i*8+:8] = item.wdata[0][(lane+i)*8+:8];
    end
    key = word_key(item.addr, bytes == 8);
    if (item.opcode == WOP_FETCH_ADD) begin
      op.any_value = 1'b1;
      word_mixed[key] = 1'b1;
      fetch_add_results(item, op, bytes, operand);
    end else begin
      for (int unsigned i = 0; i < bytes; i++) begin
        foreach (history[item.addr+i].writes[n]) begin
          if (history[item.addr+i].writes[n].op == op) begin
            history[item.addr+i].writes[n].value = operand[i*8+:8];
          end
        end
      end
      word_writes[key][longint'(operand&(bytes==8?'1 : 64'h0000_0000_ffff_ffff))]++;
    end
    op.value_known = 1'b1;
    aborted_atomics++;
    sea_tb_report::info("model", $sformatf(
                        "reset cut off atomic %s; its write is optional", item.describe()));
  endfunction

  function void complete(sea_axi_item item);
    sea_mem_op op;
    logic [1:0] list[$];
    if (!enabled || !op_of_item.exists(item.serial)) begin
      return;
    end
    op = op_of_item[item.serial];
    op_of_item.delete(item.serial);
    in_flight.delete(op.serial);
    op.complete_cycle = item.complete_cycle;
    op.pending = 1'b0;
    refresh_horizon();
    allowed(item, list);

    if (item.kind == AXI_READ) begin
      check_read(item, op, list);
    end else if (item.kind == AXI_ATOMIC) begin
      check_atomic(item, op, list);
    end else begin
      if (resp_ok(item.bresp, list)) begin
        sea_tb_report::passed_check();
      end else begin
        sea_tb_report::error("model", $sformatf(
                             "bresp %0d not allowed for %s", item.bresp, item.describe()));
      end
      if (item.bresp != 2'(RESP_OKAY)) begin
        remove_op(op);
      end
    end
    if (++completions_since_prune >= 256) begin
      completions_since_prune = 0;
      prune_all();
    end
  endfunction

  function void check_read(sea_axi_item item, sea_mem_op op, logic [1:0] list[$]);
    string what;
    loads_checked++;
    for (int unsigned k = 0; k < item.beats(); k++) begin
      logic [AXI_ADDR_W-1:0] beat_address;
      logic [AXI_ADDR_W-1:0] base;
      if (resp_ok(item.rresp[k], list)) begin
        sea_tb_report::passed_check();
      end else begin
        sea_tb_report::error(
            "model", $sformatf(
            "rresp %0d on beat %0d not allowed for %s", item.rresp[k], k, item.describe()));
      end
      if (item.rresp[k] != 2'(RESP_OKAY)) begin
        void'(sea_tb_report::check(
            item.rdata[k] == '0,
            "model",
            $sformatf(
                "error beat %0d with non-zero data: %s", k, item.describe())
        ));
        continue;
      end
      if (!item.check_data) begin
        continue;
      end
      beat_address = item.beat_addr(k);
      if (!tracked(beat_address)) begin
        continue;
      end
      init_line(beat_address[AXI_ADDR_W-1:LINE_OFF_W]);
      base = beat_address & ~AXI_ADDR_W'(BEAT_BYTES - 1);
      what = $sformatf("load %s beat %0d", item.describe(), k);
      for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
        judge(base + i, item.rdata[k][i*8+:8], op, what);
      end
    end
  endfunction

  function void check_atomic(sea_axi_item item, sea_mem_op op, logic [1:0] list[$]);
    int unsigned bytes;
    int unsigned lane;
    logic [63:0] old_value;
    logic [63:0] operand;
    logic [63:0] compare;
    logic [63:0] new_value;
    logic [63:0] size_mask;
    bit writes;
    longint unsigned key;
    string what;
    atomics_checked++;
    void'(sea_tb_report::check(
        resp_ok(
            item.bresp, list
        ),
        "model",
        $sformatf(
            "atomic bresp %0d not allowed for %s", item.bresp, item.describe())
    ));
    void'(sea_tb_report::check(
        item.rresp.size() == 1 && item.rresp[0] === item.bresp,
        "model",
        $sformatf(
            "atomic rresp %0d differs from bresp %0d: %s",
            item.rresp[0],
            item.bresp,
            item.describe())
    ));
    if (item.rresp[0] != 2'(RESP_OKAY)) begin
      void'(sea_tb_report::check(
          item.rdata[0] == '0,
          "model",
          $sformatf(
              "failed atomic with non-zero r data: %s", item.describe())
      ));
    end
    if (item.bresp != 2'(RESP_OKAY) || item.rresp[0] != 2'(RESP_OKAY) || !tracked(
            item.addr
        ) || op.value_known) begin
      if (!op.value_known) begin
        remove_op(op);
        op.value_known = 1'b1;
      end
      return;
    end
    bytes = item.operand_bytes();
    lane = int'(item.addr % BEAT_BYTES);
    size_mask = bytes == 8 ? '1 : 64'h0000_0000_ffff_ffff;
    old_value = '0;
    operand = '0;
    compare = '0;
    for (int unsigned i = 0; i < bytes; i++) begin
      old_value[i*8+:8] = item.rdata[0][(lane+i)*8+:8];
      operand[i*8+:8]   = item.wdata[0][(lane+i)*8+:8];
      compare[i*8+:8]   = item.wdata[0][((lane^16)+i)*8+:8];
    end

    // other lanes of the r beat are zero
    for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
      if (i < lane || i >= lane + bytes) begin
        if (item.rdata[0][i*8+:8] !== 8'h00) begin
          sea_tb_report::error("model", $sformatf(
                               "atomic r beat lane %0d not zero: %s", i, item.describe()));
          break;
        end
      end
    end

    writes = 1'b1;
    case (item.opcode)
      WOP_FETCH_ADD: new_value = (old_value + operand) & size_mask;
      WOP_SWAP: new_value = operand;
      default: begin
        writes = old_value == compare;
        new_value = writes ? operand : old_value;
      end
    endcase

    // old value: what a load over the atomic's lifetime may see
    what = $sformatf("atomic old value %s", item.describe());
    for (int unsigned i = 0; i < bytes; i++) begin
      judge(item.addr + i, old_value[i*8+:8], op, what);
    end

    // fill in the written value, or drop a failed compare-swap
    if (writes) begin
      for (int unsigned i = 0; i < bytes; i++) begin
        foreach (history[item.addr+i].writes[n]) begin
          if (history[item.addr+i].writes[n].op == op) begin
            history[item.addr+i].writes[n].value = new_value[i*8+:8];
          end
        end
      end
      op.value_known = 1'b1;
    end else begin
      remove_op(op);
      op.value_known = 1'b1;
    end

    // no two atomics read the same write of one word
    key = word_key(item.addr, bytes == 8);
    if (!word_mixed.exists(key) && item.opcode != WOP_CMP_SWAP) begin
      amo_reads[key][longint'(old_value)]++;
    end
    if (writes) begin
      word_writes[key][longint'(new_value)]++;
    end
    retry_deferred(1'b0);
  endfunction

  // oldest address handshake still waiting for completion
  function longint oldest_active();
    longint oldest;
    oldest = longint'(sea_tb_report::cycle);
    foreach (in_flight[serial]) begin
      if (in_flight[serial].issue_cycle < oldest) begin
        oldest = in_flight[serial].issue_cycle;
      end
    end
    return oldest;
  endfunction

  // drop writes that no present or future read can see
  function void prune(longint unsigned addr);
    longint horizon;
    int newest;
    sea_byte_history entries;
    sea_mem_op keep;
    if (final_phase) begin
      return;
    end
    horizon = horizon_cache;
    if (longint'(sea_tb_report::cycle) - writeback_window < horizon) begin
      horizon = longint'(sea_tb_report::cycle) - writeback_window;
    end
    newest  = -1;
    entries = history[addr];
    foreach (entries.writes[i]) begin
      sea_mem_op op;
      op = entries.writes[i].op;
      if (!op.optional && op.value_known && !op.pending && op.complete_cycle < horizon) begin
        if (newest < 0 || op.issue_cycle > entries.writes[newest].op.issue_cycle) begin
          newest = i;
        end
      end
    end
    if (newest < 0) begin
      return;
    end
    keep = entries.writes[newest].op;
    for (int i = entries.writes.size() - 1; i >= 0; i--) begin
      if (entries.writes[i].op.done_time() < keep.issue_cycle && entries.writes[i].op != keep) begin
        entries.writes.delete(i);
      end
    end
  endfunction

  // refreshed once per completion; every in-flight operation issued after it
  function void refresh_horizon();
    horizon_cache = oldest_active() - 2;
    foreach (deferred[i]) begin
      if (deferred[i].op.issue_cycle - 2 < horizon_cache) begin
        horizon_cache = deferred[i].op.issue_cycle - 2;
      end
    end
  endfunction

  function void prune_all();
    foreach (history[addr]) begin
      prune(addr);
    end
  endfunction

  // peer agent and home memory events
  virtual function void host_store(longint unsigned cycle, bit [41:0] line, bit [511:0] data,
                                   bit [63:0] mask);
    sea_mem_op op;
    if (!enabled) begin
      return;
    end
    init_line(line);
    op = new(PORT_PEER, line, longint'(sea_tb_report::cycle));
    op.accept_cycle = op.issue_cycle;
    op.complete_cycle = op.issue_cycle;
    op.pending = 1'b0;
    if (mask == '1) begin
      clear_poison(line);
    end
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      if (mask[i]) begin
        add_write({line, 6'(i)}, data[i*8+:8], op);
      end
    end
  endfunction

  virtual function void host_load(longint unsigned cycle, bit [41:0] line, bit [511:0] data);
    sea_mem_op op;
    string what;
    if (!enabled) begin
      return;
    end
    init_line(line);
    op = new(PORT_PEER, line, longint'(sea_tb_report::cycle));
    op.accept_cycle = op.issue_cycle;
    op.complete_cycle = op.issue_cycle;
    op.pending = 1'b0;
    peer_loads_checked++;
    if (line_poisoned.exists(line)) begin
      return;
    end
    what = $sformatf("peer load of line 0x%0h", line);
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      judge({line, 6'(i)}, data[i*8+:8], op, what);
    end
    if (final_phase) begin
      peer_final_lines[line] = 1'b1;
    end
  endfunction

  // the home takes data only from an owner, so it is the line's value of the last few cycles
  virtual function void device_writeback(longint unsigned cycle, bit [41:0] line, bit [511:0] data,
                                         bit poison);
    sea_mem_op op;
    string what;
    if (!enabled) begin
      return;
    end
    if (poison) begin
      line_poisoned[line] = 1'b1;
      return;
    end
    clear_poison(line);
    if (!line_known.exists(line)) begin
      return;
    end
    op = new(PORT_PEER, line, longint'(sea_tb_report::cycle) - writeback_window);
    op.accept_cycle = op.issue_cycle;
    op.complete_cycle = longint'(sea_tb_report::cycle);
    op.pending = 1'b0;
    writebacks_checked++;
    what = $sformatf("writeback of line 0x%0h", line);
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      judge({line, 6'(i)}, data[i*8+:8], op, what);
    end
  endfunction


  // a line image seen with nothing in flight
  function void check_image(logic [LINE_ADDR_W-1:0] line, logic [LINE_W-1:0] data, string what);
    sea_mem_op op;
    init_line(line);
    op = new(PORT_PEER, line, longint'(sea_tb_report::cycle));
    op.complete_cycle = op.issue_cycle;
    op.pending = 1'b0;
    what = $sformatf("%s of line 0x%0h", what, line);
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      judge({line, 6'(i)}, data[i*8+:8], op, what);
    end
  endfunction

  // no two atomics read the same write of a word; results arrive out of order, so judged last
  function void check_atomicity();
    foreach (amo_reads[key]) begin
      if (word_mixed.exists(key)) begin
        continue;
      end
      foreach (amo_reads[key][value]) begin
        int unsigned written;
        written = word_writes[key].exists(value) ? word_writes[key][value] : 0;
        if (amo_reads[key][value] > written) begin
          sea_tb_report::error("model", $sformatf(
                               "%0d atomics at 0x%0h read 0x%0h, which was written %0d times",
                               amo_reads[key][value],
                               key >> 1,
                               value,
                               written
                               ));
        end else begin
          sea_tb_report::passed_check();
        end
      end
    end
  endfunction

  function void report();
    retry_deferred(1'b1);
    check_atomicity();
    sea_tb_report::info("model", $sformatf(
                        "%0d loads, %0d bytes, %0d atomics, %0d peer loads, %0d writebacks checked",
                        loads_checked,
                        bytes_checked,
                        atomics_checked,
                        peer_loads_checked,
                        writebacks_checked
                        ));
    void'(sea_tb_report::check(
        in_flight.size() == 0,
        "model",
        $sformatf(
            "%0d transactions never completed", in_flight.size())
    ));
  endfunction
  // a reset that drops a line from the cache without writeback leaves memory's value as the
  // line's only value; the line's history starts again from the source
  function void restart_line(logic [LINE_ADDR_W-1:0] line);
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      history.delete({line, 6'(i)});
      final_value.delete({line, 6'(i)});
    end
    for (int unsigned w = 0; w < LINE_BYTES; w += 4) begin
      word_writes.delete(word_key({line, 6'(w)}, 1'b0));
      word_writes.delete(word_key({line, 6'(w)}, 1'b1));
      word_mixed.delete(word_key({line, 6'(w)}, 1'b0));
      word_mixed.delete(word_key({line, 6'(w)}, 1'b1));
      amo_reads.delete(word_key({line, 6'(w)}, 1'b0));
      amo_reads.delete(word_key({line, 6'(w)}, 1'b1));
    end
    line_known.delete(line);
    line_poisoned.delete(line);
    line_cleaned.delete(line);
    init_line(line);
  endfunction

endclass
