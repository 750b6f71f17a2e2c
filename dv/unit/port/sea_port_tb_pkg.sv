package sea_port_tb_pkg;
  import sea_pkg::*;

  localparam int unsigned HALF_BYTES = 32;

  // set by the testbench top
  int tb_banks = 1;
  localparam logic [PAGE_W-1:0] HOST_BASE = PAGE_W'('h100);
  localparam logic [PAGE_W-1:0] HOST_LIMIT = PAGE_W'('h180);
  localparam logic [PAGE_W-1:0] DEV_BASE = PAGE_W'('h300);
  localparam logic [PAGE_W-1:0] DEV_LIMIT = PAGE_W'('h308);

  typedef enum {
    KIND_READ,
    KIND_WRITE,
    KIND_ATOMIC,
    KIND_HINT,
    KIND_RESERVED
  } kind_e;

  // shared error count and cycle
  class report;
    static int errors = 0;
    static int checks = 0;
    static longint cycle = 0;

    static function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= 20) begin
          $display("ERROR cycle %0d: %s", cycle, what);
        end
      end
    endfunction
  endclass

  // initial memory contents, the same for the bank model and the reference model
  function automatic logic [7:0] initial_byte(logic [ADDR_W-1:0] addr);
    return addr[7:0] ^ addr[15:8] ^ {addr[23:20], addr[19:16]} ^ 8'h5a;
  endfunction

  // byte memory, lines made on first touch
  class memory;
    logic [LINE_W-1:0] lines[logic [LINE_ADDR_W-1:0]];

    function logic [LINE_W-1:0] get_line(logic [LINE_ADDR_W-1:0] line);
      logic [LINE_W-1:0] value;
      if (!lines.exists(line)) begin
        for (int i = 0; i < LINE_BYTES; i++) begin
          value[i*8+:8] = initial_byte({line, LINE_OFF_W'(i)});
        end
        lines[line] = value;
      end
      return lines[line];
    endfunction

    function logic [7:0] get_byte(logic [ADDR_W-1:0] addr);
      logic [LINE_W-1:0] value;
      value = get_line(addr[ADDR_W-1:LINE_OFF_W]);
      return value[addr[LINE_OFF_W-1:0]*8+:8];
    endfunction

    function void set_byte(logic [ADDR_W-1:0] addr, logic [7:0] value);
      logic [LINE_W-1:0] line_value;
      line_value = get_line(addr[ADDR_W-1:LINE_OFF_W]);
      line_value[addr[LINE_OFF_W-1:0]*8+:8] = value;
      lines[addr[ADDR_W-1:LINE_OFF_W]] = line_value;
    endfunction

    function void copy_from(memory other);
      lines = other.lines;
    endfunction
  endclass

  // one AXI burst with what the specification says must come back
  class burst;
    kind_e                    kind;
    logic   [   AXI_ID_W-1:0] id;
    logic   [     ADDR_W-1:0] addr;
    logic   [            7:0] len;
    logic   [            2:0] size;
    logic   [            1:0] burst_type;
    logic   [STREAM_ID_W-1:0] stream;
    logic   [  AMO_OPC_W-1:0] opcode;
    logic   [ AXI_DATA_W-1:0] wdata        [$];
    logic   [ AXI_STRB_W-1:0] wstrb        [$];
    int                       w_delay;
    burst                     after;
    logic   [ AXI_DATA_W-1:0] expect_data  [$];
    logic   [            1:0] expect_rresp [$];
    logic   [            1:0] expect_bresp;
    int                       r_seen;
    // beats of a read that races another port's write are kept, not compared with the model
    bit                       keep_data;
    logic   [ AXI_DATA_W-1:0] got_data     [$];
    bit                       b_seen;
    longint                   done_cycle;
    longint                   accept_cycle;

    function int beats();
      return int'(len) + 1;
    endfunction

    function bit has_r();
      return kind == KIND_READ || kind == KIND_ATOMIC;
    endfunction

    function bit has_w();
      return kind != KIND_READ;
    endfunction

    function string describe();
      return $sformatf(
          "%s id %0d addr %h len %0d size %0d burst %0d",
          kind.name(),
          id,
          addr,
          len,
          size,
          burst_type
      );
    endfunction
  endclass

  // the reference model, from the interface specification: one port's requests applied in
  // the order of their address handshakes
  class port_model;
    memory              mem;
    logic  [PAGE_W-1:0] host_base                             = HOST_BASE;
    logic  [PAGE_W-1:0] host_limit                            = HOST_LIMIT;
    logic  [PAGE_W-1:0] dev_base                              = DEV_BASE;
    logic  [PAGE_W-1:0] dev_limit                             = DEV_LIMIT;
    bit                 error_lines[logic [LINE_ADDR_W-1:0]];

    function new();
      mem = new();
    endfunction

    function bit in_map(logic [ADDR_W-1:0] addr);
      logic [PAGE_W-1:0] page;
      page = addr[ADDR_W-1:PAGE_OFF_W];
      // device memory ends 64 GiB above the device window base
      return (page >= host_base && page < host_limit)
          || (page >= dev_base && page < dev_limit
              && (PAGE_W + 1)'(page) < (PAGE_W + 1)'(dev_base) + (PAGE_W + 1)'(1 << 24));
    endfunction

    function bit malformed_burst(burst item);
      longint unsigned bytes;
      longint unsigned first;
      longint unsigned last;
      bytes = 64'd1 << item.size;
      if (item.burst_type == 2'b00 || item.burst_type == 2'b11 || item.size > 3'd5) begin
        return 1'b1;
      end
      if (item.burst_type == 2'b10) begin
        return !(item.len inside {8'd1, 8'd3, 8'd7, 8'd15}) || (item.addr % bytes) != 0;
      end
      first = (item.addr / bytes) * bytes;
      last  = first + (longint'(item.len) + 1) * bytes - 1;
      return (last >> PAGE_OFF_W) != (item.addr >> PAGE_OFF_W);
    endfunction

    // byte address of beat n and whether byte a of the bus is inside the transfer
    function logic [ADDR_W-1:0] beat_addr(burst item, int n);
      longint unsigned bytes;
      longint unsigned total;
      longint unsigned boundary;
      bytes = 64'd1 << item.size;
      if (item.burst_type == 2'b10) begin
        total = bytes * item.beats();
        boundary = (item.addr / total) * total;
        return ADDR_W'(boundary + ((item.addr - boundary) + n * bytes) % total);
      end
      if (n == 0) begin
        return item.addr;
      end
      return ADDR_W'((item.addr / bytes) * bytes + n * bytes);
    endfunction

    function bit lane_in_beat(burst item, int n, int lane);
      logic [ADDR_W-1:0] addr;
      longint unsigned bytes;
      longint unsigned low;
      addr  = beat_addr(item, n);
      bytes = 64'd1 << item.size;
      low   = (addr / bytes) * bytes;
      return (lane >= int'(addr % HALF_BYTES)) && (lane < int'(low % HALF_BYTES + bytes));
    endfunction

    function void read(burst item);
      logic [1:0] resp;
      logic [ADDR_W-1:0] addr;
      logic [ADDR_W-1:0] half;
      logic [AXI_DATA_W-1:0] data;
      resp = malformed_burst(item) ? 2'(RESP_SLVERR) :
          in_map(item.addr) ? 2'(RESP_OKAY) : 2'(RESP_DECERR);
      for (int n = 0; n < item.beats(); n++) begin
        addr = beat_addr(item, n);
        half = addr & ~ADDR_W'(HALF_BYTES - 1);
        data = '0;
        if (resp == 2'(RESP_OKAY) && error_lines.exists(addr[ADDR_W-1:LINE_OFF_W])) begin
          item.expect_rresp.push_back(2'(RESP_SLVERR));
        end else begin
          item.expect_rresp.push_back(resp);
        end
        if (item.expect_rresp[n] == 2'(RESP_OKAY)) begin
          for (int i = 0; i < HALF_BYTES; i++) begin
            data[i*8+:8] = mem.get_byte(half + ADDR_W'(i));
          end
        end
        item.expect_data.push_back(data);
      end
    endfunction

    function void write(burst item);
      logic [ADDR_W-1:0] addr;
      bit failed;
      logic [ADDR_W-1:0] half;
      if (malformed_burst(item)) begin
        item.expect_bresp = 2'(RESP_SLVERR);
        return;
      end
      if (!in_map(item.addr)) begin
        item.expect_bresp = 2'(RESP_DECERR);
        return;
      end
      failed = 1'b0;
      for (int n = 0; n < item.beats(); n++) begin
        addr = beat_addr(item, n);
        half = addr & ~ADDR_W'(HALF_BYTES - 1);
        for (int lane = 0; lane < HALF_BYTES; lane++) begin
          if (lane_in_beat(item, n, lane) && item.wstrb[n][lane]) begin
            if (error_lines.exists(half[ADDR_W-1:LINE_OFF_W])) begin
              failed = 1'b1;
            end else begin
              mem.set_byte(half + ADDR_W'(lane), item.wdata[n][lane*8+:8]);
            end
          end
        end
      end
      item.expect_bresp = failed ? 2'(RESP_SLVERR) : 2'(RESP_OKAY);
    endfunction

    function void atomic(burst item);
      int bytes;
      int lane;
      logic [63:0] old_value;
      logic [63:0] operand;
      logic [63:0] compare;
      logic [63:0] new_value;
      logic [AXI_DATA_W-1:0] data;
      logic [1:0] resp;
      bytes = 1 << item.size;
      lane  = int'(item.addr % HALF_BYTES);
      resp  = 2'(RESP_OKAY);
      if (item.len != 0 || !(item.size inside {3'd2, 3'd3}) || item.burst_type != 2'b01
          || (item.addr % bytes) != 0) begin
        resp = 2'(RESP_SLVERR);
      end else begin
        for (int i = 0; i < bytes; i++) begin
          if (!item.wstrb[0][lane+i]) begin
            resp = 2'(RESP_SLVERR);
          end
        end
      end
      if (resp == 2'(RESP_OKAY) && !in_map(item.addr)) begin
        resp = 2'(RESP_DECERR);
      end
      if (resp == 2'(RESP_OKAY) && error_lines.exists(item.addr[ADDR_W-1:LINE_OFF_W])) begin
        resp = 2'(RESP_SLVERR);
      end
      data = '0;
      if (resp == 2'(RESP_OKAY)) begin
        old_value = '0;
        operand   = '0;
        compare   = '0;
        for (int i = 0; i < bytes; i++) begin
          old_value[i*8+:8] = mem.get_byte(item.addr + ADDR_W'(i));
          operand[i*8+:8]   = item.wdata[0][(lane+i)*8+:8];
          compare[i*8+:8]   = item.wdata[0][((lane^16)+i)*8+:8];
        end
        case (item.opcode)
          3'(WOP_FETCH_ADD): new_value = old_value + operand;
          3'(WOP_SWAP):      new_value = operand;
          default:           new_value = (old_value == compare) ? operand : old_value;
        endcase
        for (int i = 0; i < bytes; i++) begin
          mem.set_byte(item.addr + ADDR_W'(i), new_value[i*8+:8]);
          data[(lane+i)*8+:8] = old_value[i*8+:8];
        end
      end
      item.expect_data.push_back(data);
      item.expect_rresp.push_back(resp);
      item.expect_bresp = resp;
    endfunction

    function void hint(burst item);
      item.expect_bresp = (item.len == 0 && item.size == 3'd5 && item.burst_type == 2'b01)
                        ? 2'(RESP_OKAY) : 2'(RESP_SLVERR);
    endfunction

    // an address handshake, in port order
    function void accept(burst item);
      case (item.kind)
        KIND_READ:     read(item);
        KIND_WRITE:    write(item);
        KIND_ATOMIC:   atomic(item);
        KIND_HINT:     hint(item);
        KIND_RESERVED: item.expect_bresp = 2'(RESP_SLVERR);
        default:       ;
      endcase
    endfunction
  endclass

  // AXI master of one port: drives AW, W and AR, checks R and B against the model
  class axi_master;
    virtual sea_port_tb_if vif;
    port_model             model;
    string                 name;
    burst                  ar_queue        [$];
    burst                  aw_queue        [$];
    burst                  w_queue         [$];
    burst                  r_expect[int]       [$];
    burst                  b_expect[int]       [$];
    burst                  amo_expect[int];
    burst                  ar_cur;
    burst                  aw_cur;
    burst                  w_cur;
    int                    w_beat;
    int                    w_wait;
    int                    outstanding;
    int                    completed;
    int                    valid_percent            = 80;
    int                    ready_percent            = 80;
    bit                    enabled                  = 1'b1;
    bit                    stopped;
    longint                w_release_cycle;

    function new(string name, virtual sea_port_tb_if vif, port_model model);
      this.name  = name;
      this.vif   = vif;
      this.model = model;
    endfunction

    function void add(burst item);
      if (item.kind == KIND_READ) begin
        ar_queue.push_back(item);
      end else begin
        aw_queue.push_back(item);
        w_queue.push_back(item);
      end
      outstanding++;
    endfunction

    function bit idle();
      return outstanding == 0;
    endfunction

    function void drive_idle();
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.rready  <= 1'b0;
      vif.bready  <= 1'b0;
    endfunction

    // drop everything in flight, as a reset does
    function void abandon();
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      r_expect.delete();
      b_expect.delete();
      amo_expect.delete();
      ar_cur = null;
      aw_cur = null;
      w_cur = null;
      w_beat = 0;
      outstanding = 0;
      drive_idle();
    endfunction

    // an atomic is complete when both its r beat and its b have come
    function void complete(burst item);
      if (item.kind == KIND_ATOMIC && !(item.r_seen == 1 && item.b_seen)) begin
        return;
      end
      item.done_cycle = report::cycle;
      outstanding--;
      completed++;
    endfunction

    function void take_r(logic [AXI_ID_W-1:0] id, logic [AXI_DATA_W-1:0] data, logic [1:0] resp,
                         logic last);
      burst item;
      if (amo_expect.exists(int'(id))) begin
        item = amo_expect[int'(id)];
        amo_expect.delete(int'(id));
        report::check(last === 1'b1, {name, ": atomic r beat without rlast"});
        report::check(resp == item.expect_rresp[0], $sformatf(
                      "%s: atomic rresp %0d, expected %0d: %s",
                      name,
                      resp,
                      item.expect_rresp[0],
                      item.describe()
                      ));
        report::check(
            data == item.expect_data[0], $sformatf(
            "%s: atomic rdata %h, expected %h: %s", name, data, item.expect_data[0], item.describe()
            ));
        item.r_seen = 1;
        complete(item);
        return;
      end
      if (!r_expect.exists(int'(id)) || r_expect[int'(id)].size() == 0) begin
        report::check(1'b0, $sformatf("%s: r beat with id %0d and no read outstanding", name, id));
        return;
      end
      item = r_expect[int'(id)][0];
      if (item.keep_data) begin
        item.got_data.push_back(data);
        data = item.expect_data[item.r_seen];
      end
      report::check(resp == item.expect_rresp[item.r_seen], $sformatf(
                    "%s: beat %0d rresp %0d, expected %0d: %s",
                    name,
                    item.r_seen,
                    resp,
                    item.expect_rresp[item.r_seen],
                    item.describe()
                    ));
      report::check(data == item.expect_data[item.r_seen], $sformatf(
                    "%s: beat %0d rdata %h, expected %h: %s",
                    name,
                    item.r_seen,
                    data,
                    item.expect_data[item.r_seen],
                    item.describe()
                    ));
      item.r_seen++;
      report::check(last === (item.r_seen == item.beats()), $sformatf(
                    "%s: rlast %0d on beat %0d: %s", name, last, item.r_seen - 1, item.describe()));
      if (item.r_seen == item.beats()) begin
        void'(r_expect[int'(id)].pop_front());
        complete(item);
      end
    endfunction

    function void take_b(logic [AXI_ID_W-1:0] id, logic [1:0] resp);
      burst item;
      if (!b_expect.exists(int'(id)) || b_expect[int'(id)].size() == 0) begin
        report::check(1'b0, $sformatf("%s: b with id %0d and no write outstanding", name, id));
        return;
      end
      item = b_expect[int'(id)].pop_front();
      report::check(
          resp == item.expect_bresp, $sformatf(
          "%s: bresp %0d, expected %0d: %s", name, resp, item.expect_bresp, item.describe()));
      item.b_seen = 1'b1;
      complete(item);
    endfunction

    task run();
      bit hs_ar;
      bit hs_aw;
      bit hs_w;
      bit hs_r;
      bit hs_b;
      logic [AXI_ID_W-1:0] rid;
      logic [AXI_DATA_W-1:0] rdata;
      logic [1:0] rresp;
      logic rlast;
      logic [AXI_ID_W-1:0] bid;
      logic [1:0] bresp;
      drive_idle();
      forever begin
        @(negedge vif.clk);
        hs_ar = vif.arvalid === 1'b1 && vif.arready === 1'b1;
        hs_aw = vif.awvalid === 1'b1 && vif.awready === 1'b1;
        hs_w  = vif.wvalid === 1'b1 && vif.wready === 1'b1;
        hs_r  = vif.rvalid === 1'b1 && vif.rready === 1'b1;
        hs_b  = vif.bvalid === 1'b1 && vif.bready === 1'b1;
        rid   = vif.rid;
        rdata = vif.rdata;
        rresp = vif.rresp;
        rlast = vif.rlast;
        bid   = vif.bid;
        bresp = vif.bresp;
        if (!enabled) begin
          report::check(vif.arready !== 1'b1 && vif.awready !== 1'b1 && vif.wready !== 1'b1, {
                        name, ": ready while the port is closed"});
        end
        @(posedge vif.clk);
        if (stopped) begin
          continue;
        end

        // the write counts as the earlier when both address handshakes meet
        if (hs_aw) begin
          aw_cur.accept_cycle = report::cycle;
          model.accept(aw_cur);
          if (aw_cur.kind == KIND_ATOMIC) begin
            amo_expect[int'(aw_cur.id)] = aw_cur;
          end
          b_expect[int'(aw_cur.id)].push_back(aw_cur);
          aw_cur = null;
        end
        if (hs_ar) begin
          ar_cur.accept_cycle = report::cycle;
          model.accept(ar_cur);
          r_expect[int'(ar_cur.id)].push_back(ar_cur);
          ar_cur = null;
        end
        if (hs_w) begin
          w_beat++;
          if (w_beat == w_cur.beats()) begin
            w_cur  = null;
            w_beat = 0;
          end
        end
        if (hs_r) begin
          take_r(rid, rdata, rresp, rlast);
        end
        if (hs_b) begin
          take_b(bid, bresp);
        end

        // next values
        if (aw_cur == null && aw_queue.size() != 0 && $urandom_range(
                99
            ) < valid_percent &&
                (aw_queue[0].after == null || aw_queue[0].after.accept_cycle != 0)) begin
          aw_cur = aw_queue.pop_front();
        end
        if (aw_cur != null) begin
          vif.awvalid <= 1'b1;
          vif.awid    <= aw_cur.id;
          vif.awaddr  <= aw_cur.addr;
          vif.awlen   <= aw_cur.len;
          vif.awsize  <= aw_cur.size;
          vif.awburst <= aw_cur.burst_type;
          vif.awuser  <= {aw_cur.opcode, aw_cur.stream};
        end else begin
          vif.awvalid <= 1'b0;
        end
        if (ar_cur == null && ar_queue.size() != 0 && $urandom_range(
                99
            ) < valid_percent &&
                (ar_queue[0].after == null || ar_queue[0].after.accept_cycle != 0)) begin
          ar_cur = ar_queue.pop_front();
        end
        if (ar_cur != null) begin
          vif.arvalid <= 1'b1;
          vif.arid    <= ar_cur.id;
          vif.araddr  <= ar_cur.addr;
          vif.arlen   <= ar_cur.len;
          vif.arsize  <= ar_cur.size;
          vif.arburst <= ar_cur.burst_type;
          vif.aruser  <= ar_cur.stream;
        end else begin
          vif.arvalid <= 1'b0;
        end

        // w beats follow their aw; a burst may hold its data back for a while
        if (w_cur == null && w_queue.size() != 0 && w_queue[0].accept_cycle != 0) begin
          w_cur  = w_queue.pop_front();
          w_wait = w_cur.w_delay;
        end
        if (w_cur != null && w_wait > 0) begin
          w_wait--;
          if (w_wait == 0) begin
            w_release_cycle = report::cycle;
          end
        end
        if (w_cur != null && w_wait == 0 && (hs_w || !vif.wvalid || $urandom_range(
                99
            ) < 100) && $urandom_range(
                99
            ) < valid_percent) begin
          vif.wvalid <= 1'b1;
          vif.wdata  <= w_cur.wdata[w_beat];
          vif.wstrb  <= w_cur.wstrb[w_beat];
          vif.wlast  <= (w_beat + 1 == w_cur.beats());
        end else if (!(vif.wvalid === 1'b1 && !hs_w)) begin
          vif.wvalid <= 1'b0;
        end
        vif.rready <= $urandom_range(99) < ready_percent;
        vif.bready <= $urandom_range(99) < ready_percent;
      end
    endtask
  endclass

  // bank model from the interface rules: performs line requests as they are taken, answers
  // reads with one beat per requested half, lowest first and back to back, and writes,
  // atomics and errors with one beat, after a random delay and in any order
  class bank_model;
    virtual sea_port_tb_if clock_vif;
    virtual sea_req_if     req_vif;
    virtual sea_rsp_if     rsp_vif;
    memory                 mem;
    int                    index;
    bit                    error_lines[logic      [LINE_ADDR_W-1:0]];
    int                    ready_percent                              = 70;
    int                    delay_max                                  = 20;
    // lines answered a fixed number of cycles after they are taken, as a miss would be
    int                    line_delay[logic       [LINE_ADDR_W-1:0]];
    bit                    stall;
    int                    stores;
    int                    loads;
    longint                first_load[logic       [LINE_ADDR_W-1:0]];
    longint                first_store_cycle;
    longint                last_store_cycle;
    bank_rsp_t             pending           [$];
    bank_rsp_t             pending_second    [$];
    bit                    pending_two       [$];
    longint                due               [$];
    bank_rsp_t             current;
    bit                    current_valid;
    bank_rsp_t             second;
    bit                    second_valid;

    function new(int index, virtual sea_port_tb_if clock_vif, virtual sea_req_if req_vif,
                 virtual sea_rsp_if rsp_vif, memory mem);
      this.index     = index;
      this.clock_vif = clock_vif;
      this.req_vif   = req_vif;
      this.rsp_vif   = rsp_vif;
      this.mem       = mem;
    endfunction

    function void abandon();
      pending.delete();
      pending_second.delete();
      pending_two.delete();
      due.delete();
      current_valid = 1'b0;
      second_valid  = 1'b0;
      req_vif.ready <= 1'b0;
      rsp_vif.valid <= 1'b0;
    endfunction

    function void schedule(bank_rsp_t rsp, bit two = 1'b0, bank_rsp_t next = '0,
                           int delay = -1);
      pending.push_back(rsp);
      pending_second.push_back(next);
      pending_two.push_back(two);
      due.push_back(report::cycle + longint'((delay >= 0) ? delay : $urandom_range(delay_max)));
    endfunction

    function void perform(bank_req_t req);
      logic [LINE_W-1:0] value;
      logic [LINE_W-1:0] old_line;
      bank_rsp_t rsp;
      bank_rsp_t second;
      logic [63:0] old_value;
      logic [63:0] operand;
      logic [63:0] new_value;
      int bytes;
      int delay;
      delay = line_delay.exists(req.line) ? line_delay[req.line] : -1;
      rsp = '0;
      rsp.port = req.port;
      rsp.txn = req.txn;
      rsp.resp = RESP_OKAY;
      rsp.last = 1'b1;
      value = mem.get_line(req.line);
      old_line = value;
      // an error beat carries junk, which the port must not pass on
      if (error_lines.exists(req.line)) begin
        rsp.resp = RESP_SLVERR;
        rsp.data = {8{$urandom}};
      end
      case (req.op)
        REQ_LOAD: begin
          loads++;
          if (!first_load.exists(req.line)) begin
            first_load[req.line] = report::cycle;
          end
          rsp.kind = RSP_KIND_READ;
          if (rsp.resp != RESP_OKAY) begin
            schedule(rsp, 1'b0, '0, delay);
          end else if (req.beats == 2'b11) begin
            second = rsp;
            second.beat = 1'b1;
            second.data = value[LINE_W-1:BEAT_W];
            rsp.beat = 1'b0;
            rsp.last = 1'b0;
            rsp.data = value[BEAT_W-1:0];
            schedule(rsp, 1'b1, second, delay);
          end else begin
            rsp.beat = req.beats[1];
            rsp.data = req.beats[1] ? value[LINE_W-1:BEAT_W] : value[BEAT_W-1:0];
            schedule(rsp, 1'b0, '0, delay);
          end
        end
        REQ_STORE: begin
          stores++;
          if (first_store_cycle == 0) begin
            first_store_cycle = report::cycle;
          end
          last_store_cycle = report::cycle;
          rsp.kind = RSP_KIND_WRITE;
          if (rsp.resp == RESP_OKAY) begin
            for (int i = 0; i < LINE_BYTES; i++) begin
              if (req.mask[i]) begin
                value[i*8+:8] = req.data[i*8+:8];
              end
            end
            mem.lines[req.line] = value;
          end
          schedule(rsp, 1'b0, '0, delay);
        end
        REQ_AMO: begin
          stores++;
          rsp.kind = RSP_KIND_AMO;
          bytes = req.amo_wide ? 8 : 4;
          rsp.beat = req.amo_offset[LINE_OFF_W-1];
          if (rsp.resp == RESP_OKAY) begin
            old_value = '0;
            operand   = '0;
            for (int i = 0; i < bytes; i++) begin
              old_value[i*8+:8] = value[(int'(req.amo_offset)+i)*8+:8];
              operand[i*8+:8]   = req.data[(int'(req.amo_offset)+i)*8+:8];
            end
            case (req.amo_op)
              AMO_ADD: new_value = old_value + operand;
              AMO_SWAP: new_value = operand;
              default:
              new_value = (old_value == (req.amo_wide ? req.amo_compare
                                                        : {32'h0, req.amo_compare[31:0]}))
                        ? operand : old_value;
            endcase
            for (int i = 0; i < bytes; i++) begin
              value[(int'(req.amo_offset)+i)*8+:8] = new_value[i*8+:8];
            end
            mem.lines[req.line] = value;
            rsp.data = rsp.beat ? old_line[LINE_W-1:BEAT_W] : old_line[BEAT_W-1:0];
          end
          schedule(rsp, 1'b0, '0, delay);
        end
        default: report::check(1'b0, $sformatf("bank %0d: unexpected op %0d", index, req.op));
      endcase
    endfunction

    task run();
      bit hs_req;
      bit hs_rsp;
      bank_req_t req;
      int pick;
      req_vif.ready <= 1'b0;
      rsp_vif.valid <= 1'b0;
      forever begin
        @(negedge clock_vif.clk);
        hs_req = req_vif.valid === 1'b1 && req_vif.ready === 1'b1;
        hs_rsp = rsp_vif.valid === 1'b1 && rsp_vif.ready === 1'b1;
        req = req_vif.req;
        @(posedge clock_vif.clk);
        if (hs_req) begin
          report::check(32'(req.line) % tb_banks == index, $sformatf(
                        "bank %0d: request for line %h", index, req.line));
          perform(req);
        end
        if (hs_rsp) begin
          current_valid = second_valid;
          current = second;
          second_valid = 1'b0;
        end

        // a read's second beat follows its first at once
        if (!current_valid) begin
          pick = -1;
          for (int i = 0; i < pending.size(); i++) begin
            if (due[i] <= report::cycle && pick < 0) begin
              pick = i;
            end
          end
          if (pick >= 0) begin
            current = pending[pick];
            current_valid = 1'b1;
            second = pending_second[pick];
            second_valid = pending_two[pick];
            pending.delete(pick);
            pending_second.delete(pick);
            pending_two.delete(pick);
            due.delete(pick);
          end
        end
        rsp_vif.valid <= current_valid;
        rsp_vif.rsp   <= current;
        req_vif.ready <= !stall && $urandom_range(99) < ready_percent;
      end
    endtask
  endclass

  // ports, banks and models of one run
  class environment;
    axi_master masters     [];
    port_model models      [];
    bank_model banks       [];
    memory     bank_memory;
    int        ports;

    function new(int ports);
      this.ports = ports;
      masters = new[ports];
      models = new[ports];
      bank_memory = new();
      for (int p = 0; p < ports; p++) begin
        models[p] = new();
      end
    endfunction

    function void add_error_line(logic [LINE_ADDR_W-1:0] line);
      for (int p = 0; p < ports; p++) begin
        models[p].error_lines[line] = 1'b1;
      end
      foreach (banks[b]) begin
        banks[b].error_lines[line] = 1'b1;
      end
    endfunction

    // bytes of port p's own region, so that ports never share a line
    function logic [ADDR_W-1:0] region(int p);
      return {HOST_BASE + PAGE_W'(p * 32), PAGE_OFF_W'(0)};
    endfunction

    task wait_idle(int limit);
      int waited;
      bit busy;
      waited = 0;
      do begin
        @(posedge masters[0].vif.clk);
        waited++;
        busy = 1'b0;
        foreach (masters[p]) begin
          busy |= !masters[p].idle();
        end
      end while (busy && waited < limit);
      report::check(!busy, $sformatf("traffic still outstanding after %0d cycles", limit));
    endtask

    task wait_cycles(int count);
      repeat (count) @(posedge masters[0].vif.clk);
    endtask

    function int completed();
      int total;
      total = 0;
      foreach (masters[p]) begin
        total += masters[p].completed;
      end
      return total;
    endfunction
  endclass

  // burst builders
  function automatic burst make_read(logic [AXI_ID_W-1:0] id, logic [ADDR_W-1:0] addr,
                                     logic [7:0] len, logic [2:0] size, logic [1:0] burst_type);
    burst item;
    item = new();
    item.kind = KIND_READ;
    item.id = id;
    item.addr = addr;
    item.len = len;
    item.size = size;
    item.burst_type = burst_type;
    item.stream = 6'($urandom);
    return item;
  endfunction

  // strobes only on the lanes of each beat, all of them or a random part
  function automatic burst make_write(port_model model, logic [AXI_ID_W-1:0] id,
                                      logic [ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                      logic [1:0] burst_type, bit partial);
    burst item;
    logic [AXI_STRB_W-1:0] strobe;
    item = make_read(id, addr, len, size, burst_type);
    item.kind = KIND_WRITE;
    item.opcode = 3'(WOP_WRITE);
    for (int n = 0; n < item.beats(); n++) begin
      strobe = '0;
      if (size <= 3'd5 && burst_type != 2'b00 && burst_type != 2'b11) begin
        for (int lane = 0; lane < AXI_STRB_W; lane++) begin
          strobe[lane] = model.lane_in_beat(item, n, lane) && (!partial || $urandom_range(3) != 0);
        end
      end else begin
        strobe = '1;
      end
      item.wstrb.push_back(strobe);
      item.wdata.push_back({8{$urandom}});
    end
    return item;
  endfunction

  function automatic burst make_atomic(logic [AXI_ID_W-1:0] id, logic [ADDR_W-1:0] addr,
                                       logic [2:0] size, logic [AMO_OPC_W-1:0] opcode,
                                       logic [63:0] operand, logic [63:0] compare, bit strobes_ok);
    burst item;
    int lane;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strobe;
    item = make_read(id, addr, 8'd0, size, 2'b01);
    item.kind = KIND_ATOMIC;
    item.opcode = opcode;
    lane = int'(addr % HALF_BYTES);
    data = {8{$urandom}};
    strobe = '0;
    for (int i = 0; i < 8; i++) begin
      if (i < (1 << size)) begin
        data[((lane+i)%32)*8+:8] = operand[i*8+:8];
        data[(((lane^16)+i)%32)*8+:8] = compare[i*8+:8];
        strobe[(lane+i)%32] = strobes_ok || i != 0;
      end
    end
    item.wdata.push_back(data);
    item.wstrb.push_back(strobe);
    return item;
  endfunction

  function automatic burst make_hint(logic [AXI_ID_W-1:0] id, bit well_formed);
    burst item;
    item = make_read(id, ADDR_W'('h1234), well_formed ? 8'd0 : 8'd1, 3'd5, 2'b01);
    item.kind = KIND_HINT;
    item.opcode = 3'(WOP_HINT);
    for (int n = 0; n < item.beats(); n++) begin
      item.wdata.push_back({8{$urandom}});
      item.wstrb.push_back('1);
    end
    return item;
  endfunction

  function automatic burst make_reserved(logic [AXI_ID_W-1:0] id, logic [ADDR_W-1:0] addr,
                                         logic [AMO_OPC_W-1:0] opcode);
    burst item;
    item = make_read(id, addr, 8'd0, 3'd5, 2'b01);
    item.kind = KIND_RESERVED;
    item.opcode = opcode;
    item.wdata.push_back({8{$urandom}});
    item.wstrb.push_back('1);
    return item;
  endfunction

endpackage
