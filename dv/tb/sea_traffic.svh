// random engine traffic against a pool of lines
class sea_traffic;
  sea_tb_env env;
  logic [LINE_ADDR_W-1:0] lines[$];
  logic [LINE_ADDR_W-1:0] burst_lines[$];

  // mix, percent of operations
  int unsigned load_pct = 40;
  int unsigned store_pct = 25;
  int unsigned partial_pct = 15;
  int unsigned atomic_pct = 15;
  int unsigned burst_pct = 5;
  int unsigned narrow_pct = 20;
  int unsigned atomic_word_count = 4;

  logic [63:0] seen[longint unsigned];

  function new(sea_tb_env env);
    this.env = env;
  endfunction

  function logic [LINE_ADDR_W-1:0] pick_line();
    return lines[$urandom%lines.size()];
  endfunction

  function logic [AXI_DATA_W-1:0] random_beat();
    logic [AXI_DATA_W-1:0] value;
    for (int unsigned i = 0; i < AXI_DATA_W / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  function sea_axi_item make_load();
    sea_axi_item item;
    item = new();
    item.kind = AXI_READ;
    item.stream = STREAM_ID_W'($urandom % 4);
    if ($urandom % 100 < narrow_pct) begin
      item.size = 3'($urandom_range(0, 4));
      item.addr = {pick_line(), 6'($urandom)} & ~AXI_ADDR_W'((1 << item.size) - 1);
      item.len  = 8'd0;
    end else begin
      item.addr = {pick_line(), 6'($urandom % 2 * 32)};
      item.len  = 8'($urandom % 2);
      if (item.len == 1) begin
        item.addr[5] = 1'b0;
      end
    end
    return item;
  endfunction

  function sea_axi_item make_store(bit partial);
    sea_axi_item item;
    item = new();
    item.kind = AXI_WRITE;
    item.stream = STREAM_ID_W'($urandom % 4);
    if (partial && $urandom % 100 < narrow_pct) begin
      item.size = 3'($urandom_range(0, 4));
      item.addr = {pick_line(), 6'($urandom)} & ~AXI_ADDR_W'((1 << item.size) - 1);
      item.len  = 8'd0;
    end else begin
      item.addr = {pick_line(), 6'($urandom % 2 * 32)};
      item.len  = 8'($urandom % 2);
      if (item.len == 1) begin
        item.addr[5] = 1'b0;
      end
    end
    for (int unsigned k = 0; k < item.beats(); k++) begin
      logic [AXI_STRB_W-1:0] strb;
      strb = item.beat_lanes(k);
      if (partial) begin
        strb &= {$urandom, $urandom} | AXI_STRB_W'(1 << ($urandom % AXI_STRB_W));
        if ((strb & item.beat_lanes(k)) == '0) begin
          strb = item.beat_lanes(k);
        end
      end
      item.wdata.push_back(random_beat());
      item.wstrb.push_back(strb);
    end
    return item;
  endfunction

  // bursts over the contiguous lines, incr or wrap
  function sea_axi_item make_burst();
    sea_axi_item item;
    int unsigned span;
    item = new();
    item.kind = $urandom % 2 ? AXI_READ : AXI_WRITE;
    item.stream = STREAM_ID_W'($urandom % 4);
    if ($urandom % 2) begin
      item.burst = 2'(AXI_BURST_WRAP);
      item.len = 8'((2 << ($urandom % 3)) - 1);
      span = item.beats() * BEAT_BYTES;
      item.addr = {burst_lines[0], 6'd0} + AXI_ADDR_W'(($urandom % (burst_lines.size() *
                                                                    LINE_BYTES / BEAT_BYTES)) *
                                                      BEAT_BYTES);
    end else begin
      item.len = 8'($urandom_range(1, burst_lines.size() * 2 - 1));
      span = item.beats() * BEAT_BYTES;
      item.addr = {burst_lines[0], 6'd0} + AXI_ADDR_W'(($urandom % (burst_lines.size() *
                                                                    LINE_BYTES / BEAT_BYTES -
                                                                    item.beats() + 1)) *
                                                      BEAT_BYTES);
    end
    if (item.kind == AXI_WRITE) begin
      for (int unsigned k = 0; k < item.beats(); k++) begin
        item.wdata.push_back(random_beat());
        item.wstrb.push_back($urandom % 4 == 0 ? AXI_STRB_W'({$urandom, $urandom}) : '1);
      end
    end
    return item;
  endfunction

  function sea_axi_item make_atomic();
    sea_axi_item item;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned lane;
    logic [63:0] operand;
    logic [63:0] compare;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    item = new();
    item.kind = AXI_ATOMIC;
    item.stream = STREAM_ID_W'($urandom % 4);
    item.size = $urandom % 2 ? 3'd3 : 3'd2;
    addr = {pick_line(), 6'(($urandom % atomic_word_count) * 8)};
    if (item.size == 3'd2 && $urandom % 2) begin
      addr += 4;
    end
    item.addr = addr;
    item.len  = 8'd0;
    case ($urandom % 3)
      0: item.opcode = WOP_FETCH_ADD;
      1: item.opcode = WOP_SWAP;
      default: item.opcode = WOP_CMP_SWAP;
    endcase
    operand = item.opcode == WOP_FETCH_ADD ? 64'($urandom % 1000 + 1) : {$urandom, $urandom};
    compare = seen.exists(addr) && $urandom % 4 != 0 ? seen[addr] : {$urandom, $urandom};
    lane = int'(addr % BEAT_BYTES);
    data = random_beat();
    strb = '0;
    for (int unsigned i = 0; i < item.operand_bytes(); i++) begin
      data[(lane+i)*8+:8] = operand[i*8+:8];
      data[((lane^16)+i)*8+:8] = compare[i*8+:8];
      strb[lane+i] = 1'b1;
    end
    if (item.opcode == WOP_CMP_SWAP) begin
      for (int unsigned i = 0; i < item.operand_bytes(); i++) begin
        strb[(lane^16)+i] = 1'b1;
      end
    end
    item.wdata.push_back(data);
    item.wstrb.push_back(strb);
    return item;
  endfunction

  virtual function sea_axi_item make_random();
    int unsigned roll;
    roll = $urandom % 100;
    if (roll < load_pct) begin
      return make_load();
    end
    roll -= load_pct;
    if (roll < store_pct) begin
      return make_store(1'b0);
    end
    roll -= store_pct;
    if (roll < partial_pct) begin
      return make_store(1'b1);
    end
    roll -= partial_pct;
    if (roll < atomic_pct) begin
      return make_atomic();
    end
    if (burst_lines.size() != 0) begin
      return make_burst();
    end
    return make_load();
  endfunction

  // keep observed atomic values so compare-swaps succeed often
  function void learn(sea_axi_item item);
    if (item.kind == AXI_ATOMIC && item.rdata.size() != 0) begin
      logic [63:0] old_value;
      int unsigned lane;
      lane = int'(item.addr % BEAT_BYTES);
      old_value = '0;
      for (int unsigned i = 0; i < item.operand_bytes(); i++) begin
        old_value[i*8+:8] = item.rdata[0][(lane+i)*8+:8];
      end
      seen[item.addr] = old_value;
    end
  endfunction

  task run_port(int unsigned port, int unsigned count);
    sea_axi_item items[$];
    for (int unsigned n = 0; n < count; n++) begin
      sea_axi_item item;
      item = make_random();
      env.masters[port].post(item);
      items.push_back(item);
      while (items.size() != 0 && items[0].done) begin
        learn(items.pop_front());
      end
    end
  endtask

  task run(int unsigned count_per_port);
    int unsigned finished;
    finished = 0;
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        begin
          run_port(port, count_per_port);
          finished++;
        end
      join_none
    end
    wait (finished == env.ports);
  endtask
endclass
