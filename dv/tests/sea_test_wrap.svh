// fixed 600-cycle home, host window pages 0x80000 to 0xc0000, ports without gaps
virtual class sea_test_wrap_base extends sea_test_base;
  localparam logic [PAGE_W-1:0] WINDOW_BASE = PAGE_W'(36'h8_0000);
  localparam logic [PAGE_W-1:0] WINDOW_LIMIT = PAGE_W'(36'hc_0000);
  localparam logic [PAGE_W-1:0] DEVICE_BASE = PAGE_W'(36'h20_0000);
  localparam int unsigned DEVICE_PAGES = 8;
  localparam longint unsigned TABLE_OFFSET = 64'h10_0000;
  localparam int unsigned HOME_LATENCY = 600;
  localparam int unsigned HANG_CYCLES = 20000;
  localparam logic [1:0] OKAY = 2'(RESP_OKAY);
  localparam logic [1:0] DECERR = 2'(RESP_DECERR);

  int unsigned port;

  function new(sea_tb_env env);
    super.new(env);
    budget = 2000000;
    env.window_base = WINDOW_BASE;
    env.window_limit = WINDOW_LIMIT;
    env.model.window_base = WINDOW_BASE;
    env.model.window_limit = WINDOW_LIMIT;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = HOME_LATENCY;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct  = 0;
      env.masters[p].aw_gap_pct  = 0;
      env.masters[p].w_gap_pct   = 0;
      env.masters[p].rready_pct  = 100;
      env.masters[p].bready_pct  = 100;
      env.masters[p].queue_limit = 16;
      env.masters[p].max_reads   = 64;
      env.masters[p].max_writes  = 64;
      env.masters[p].hang_cycles = HANG_CYCLES;
    end
  endfunction

  // the device window sits at 8 GiB, away from the host window and from every address used here
  task open_device_window();
    if (!sea_tb_cfg::device_mem) begin
      return;
    end
    env.apb.write_ok(REG_BIAS_BASE_LO, 32'(TABLE_OFFSET));
    env.apb.write_ok(REG_BIAS_BASE_HI, 32'(TABLE_OFFSET >> 32));
    env.apb.write_ok(REG_DEV_BASE_LO, 32'(DEVICE_BASE));
    env.apb.write_ok(REG_DEV_BASE_HI, 32'(DEVICE_BASE >> 32));
    env.apb.write_ok(REG_DEV_LIMIT_LO, 32'(DEVICE_BASE + DEVICE_PAGES));
    env.apb.write_ok(REG_DEV_LIMIT_HI, 32'((DEVICE_BASE + DEVICE_PAGES) >> 32));
  endtask

  function sea_axi_item read_item(logic [AXI_ID_W-1:0] id, logic [1:0] burst, logic [2:0] size,
                                  logic [7:0] len, logic [AXI_ADDR_W-1:0] addr);
    sea_axi_item item;
    item = new();
    item.kind = AXI_READ;
    item.id = id;
    item.id_fixed = 1'b1;
    item.burst = burst;
    item.size = size;
    item.len = len;
    item.addr = addr;
    return item;
  endfunction

  function sea_axi_item write_item(logic [AXI_ID_W-1:0] id, logic [1:0] burst, logic [2:0] size,
                                   logic [7:0] len, logic [AXI_ADDR_W-1:0] addr);
    sea_axi_item item;
    item = read_item(id, burst, size, len, addr);
    item.kind = AXI_WRITE;
    for (int unsigned k = 0; k < item.beats(); k++) begin
      item.wdata.push_back(random_beat());
      item.wstrb.push_back(item.beat_lanes(k));
    end
    return item;
  endfunction

  // lines of a burst, for the model's initial image and the final read-back
  function void touch_item(sea_axi_item item);
    for (int unsigned k = 0; k < item.beats(); k++) begin
      logic [AXI_ADDR_W-1:0] address;
      address = item.beat_addr(k);
      if (env.model.in_window(address)) begin
        env.model.init_line(address[AXI_ADDR_W-1:LINE_OFF_W]);
        touch(address[AXI_ADDR_W-1:LINE_OFF_W]);
      end
    end
  endfunction

  // a line the cache holds when the case starts
  task warm(logic [LINE_ADDR_W-1:0] line);
    sea_axi_item item;
    env.model.init_line(line);
    load_line(port, line, item);
  endtask

  // the first falling edge of the case; offsets count rising edges from the next one
  task start_case(output longint start);
    @(negedge env.ctrl.clk);
    start = longint'(sea_tb_report::cycle);
  endtask

  // the item is presented on its channel at the rising edge after start + offset
  task present_at(sea_axi_item item, longint start, int unsigned offset);
    while (longint'(sea_tb_report::cycle) < start + longint'(offset)) begin
      @(negedge env.ctrl.clk);
    end
    env.masters[port].post(item);
  endtask

  // every item must complete within the hang limit; a hang ends the test here
  task wait_done(sea_axi_item items[$], string what, output bit complete);
    longint start;
    start = longint'(sea_tb_report::cycle);
    complete = 1'b0;
    foreach (items[i]) begin
      while (!items[i].done && !items[i].aborted) begin
        if (longint'(sea_tb_report::cycle) - start > longint'(HANG_CYCLES)) begin
          sea_tb_report::fatal("test", $sformatf(
                               "%s: hang, %s not complete %0d cycles after the last address (%0d beats back): %s",
                               what,
                               items[i].describe(),
                               HANG_CYCLES,
                               items[i].kind == AXI_READ ? items[i].rdata.size() : items[i].beats_sent,
                               env.masters[port].describe_outstanding()
                               ));
          return;
        end
        @(posedge env.ctrl.clk);
      end
    end
    complete = 1'b1;
  endtask

  function void expect_read(sea_axi_item item, logic [1:0] resp, string what);
    for (int unsigned k = 0; k < item.rresp.size(); k++) begin
      void'(sea_tb_report::check(
          item.rresp[k] === resp,
          "test",
          $sformatf(
              "%s: RRESP %0d on beat %0d (address 0x%0h), expected %0d: %s",
              what,
              item.rresp[k],
              k,
              item.beat_addr(
                  k
              ),
              resp,
              item.describe())
      ));
      if (resp != OKAY) begin
        void'(sea_tb_report::check(
            item.rdata[k] == '0,
            "test",
            $sformatf(
                "%s: error beat %0d with non-zero data: %s", what, k, item.describe())
        ));
      end
    end
    void'(sea_tb_report::check(
        item.rresp.size() == item.beats(),
        "test",
        $sformatf(
            "%s: %0d R beats of %0d: %s", what, item.rresp.size(), item.beats(), item.describe())
    ));
  endfunction

  function void expect_write(sea_axi_item item, logic [1:0] resp, string what);
    void'(sea_tb_report::check(
        item.b_done && item.bresp === resp,
        "test",
        $sformatf(
            "%s: BRESP %0d, expected %0d: %s", what, item.bresp, resp, item.describe())
    ));
  endfunction

  // a line outside the map must never be requested on the link
  function void expect_no_request(logic [LINE_ADDR_W-1:0] line, longint since, string what);
    int count;
    count = 0;
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since) begin
        count++;
      end
    end
    void'(sea_tb_report::check(
        count == 0,
        "test",
        $sformatf(
            "%s: %0d link requests for line 0x%0h outside the map", what, count, line)
    ));
  endfunction

  // port line requests counted in CNT_HIT and CNT_MISS, read once every earlier event has landed
  task lookups(output logic [31:0] value);
    logic [31:0] hits;
    logic [31:0] misses;
    env.wait_cycles(4);
    env.apb.read_ok(REG_CNT_HIT, hits);
    env.apb.read_ok(REG_CNT_MISS, misses);
    value = hits + misses;
  endtask

  task expect_lookups(logic [31:0] earlier, int unsigned expected, string what);
    logic [31:0] later;
    lookups(later);
    void'(sea_tb_report::check(
        later - earlier == 32'(expected),
        "test",
        $sformatf(
            "%s: CNT_HIT + CNT_MISS rose by %0d, expected %0d line requests",
            what,
            later - earlier,
            expected)
    ));
  endtask

  function int unsigned default_port(int unsigned wanted);
    return wanted < env.ports ? wanted : env.ports - 1;
  endfunction
endclass

// a WRAP read that comes back to its first line, behind reads that hold all read slots but one
class sea_test_dir_wrap_slots_full extends sea_test_wrap_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  // one case: the INCR read from a page boundary, then the WRAP read in the next cycle
  task read_case(logic [AXI_ADDR_W-1:0] incr_addr, logic [2:0] incr_size, logic [7:0] incr_len,
                 logic [AXI_ADDR_W-1:0] wrap_addr, logic [2:0] wrap_size, logic [7:0] wrap_len,
                 int unsigned warm_incr_from, sea_axi_item others[$], string what);
    sea_axi_item incr;
    sea_axi_item wrap;
    sea_axi_item items[$];
    bit complete;
    longint start;
    incr = read_item(6'd1, 2'(AXI_BURST_INCR), incr_size, incr_len, incr_addr);
    wrap = read_item(6'd2, 2'(AXI_BURST_WRAP), wrap_size, wrap_len, wrap_addr);
    touch_item(incr);
    touch_item(wrap);
    warm(wrap_addr[AXI_ADDR_W-1:LINE_OFF_W]);
    for (int unsigned k = 0; k < incr.beats(); k++) begin
      logic [AXI_ADDR_W-1:0] address;
      address = incr.beat_addr(k);
      if (address - incr_addr >= AXI_ADDR_W'(warm_incr_from) * LINE_BYTES &&
          address % LINE_BYTES < (AXI_ADDR_W'(1) << incr_size)) begin
        warm(address[AXI_ADDR_W-1:LINE_OFF_W]);
      end
    end
    foreach (others[i]) begin
      touch_item(others[i]);
    end
    start_case(start);
    foreach (others[i]) begin
      present_at(others[i], start, 0);
    end
    present_at(incr, start, 0);
    present_at(wrap, start, 1);
    items = others;
    items.push_back(incr);
    items.push_back(wrap);
    wait_done(items, what, complete);
    if (!complete) begin
      return;
    end
    sea_tb_report::info("test", $sformatf(
                        "%s: addresses taken at cycles %0d and %0d, done at %0d and %0d",
                        what,
                        incr.issue_cycle - start,
                        wrap.issue_cycle - start,
                        incr.complete_cycle - start,
                        wrap.complete_cycle - start
                        ));
    foreach (items[i]) begin
      expect_read(items[i], OKAY, what);
    end
  endtask

  virtual task body();
    sea_axi_item none  [$];
    sea_axi_item others[$];
    port = default_port(2);

    // the reported input: 31 missing lines, then a WRAP read from the upper half of line 0x209c028
    read_case(48'h0000_8269_4000, 3'd5, 8'd61, 48'h0000_8270_0a20, 3'd5, 8'd3, 31, none,
              "31 missing lines");

    // the INCR read's first line misses and its other 30 lines hit
    read_case(48'h0000_8369_4000, 3'd5, 8'd61, 48'h0000_8370_0a20, 3'd5, 8'd3, 1, none,
              "first line missing");

    // the random case: a 28-line read of 8-byte beats and three short reads hold 31 slots, then
    // a 16-beat WRAP read of 16-byte beats from the upper half of a line
    for (int unsigned i = 0; i < 3; i++) begin
      others.push_back(
          read_item(
          6'(3 + i), 2'(AXI_BURST_INCR), 3'd5, 8'd1, 48'h0000_8469_8000 + AXI_ADDR_W'(i) * 64));
    end
    read_case(48'h0000_8469_4000, 3'd3, 8'd223, 48'h0000_bc02_a790, 3'd4, 8'd15, 28, others,
              "28 lines of 8-byte beats and three short reads");

    env.final_readback(touched);
  endtask
endclass

// the read slots hold an INCR read when a WRAP read needs its return line; a read outside the map
// comes while the return line is pending
class sea_test_dir_wrap_return_map extends sea_test_wrap_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  // ID 4 reads the WRAP read's first line, ID 1 a run of missing lines, ID 2 the WRAP read, ID 3
  // a read outside the map at out_offset, ID 5 an in-map read after it
  task map_case(logic [LINE_ADDR_W-1:0] first_line, logic [AXI_ADDR_W-1:0] incr_addr,
                logic [AXI_ADDR_W-1:0] outside_addr, int unsigned out_offset, bit follow,
                string what);
    sea_axi_item head;
    sea_axi_item incr;
    sea_axi_item wrap;
    sea_axi_item outside;
    sea_axi_item after;
    sea_axi_item items[$];
    bit complete;
    logic [31:0] earlier;
    longint start;
    int unsigned lines;
    head = read_item(6'd4, 2'(AXI_BURST_INCR), 3'd5, 8'd1, {first_line, 6'd0});
    incr = read_item(6'd1, 2'(AXI_BURST_INCR), 3'd5, 8'd59, incr_addr);
    wrap = read_item(6'd2, 2'(AXI_BURST_WRAP), 3'd5, 8'd3, {first_line, 6'd32});
    outside = read_item(6'd3, 2'(AXI_BURST_INCR), 3'd5, 8'd1, outside_addr);
    after = read_item(6'd5, 2'(AXI_BURST_INCR), 3'd2, 8'd0, {first_line + 1, 6'd4});
    touch_item(head);
    touch_item(incr);
    touch_item(wrap);
    warm(first_line);
    warm(first_line + 1);
    lookups(earlier);
    start_case(start);
    fork
      present_at(head, start, 0);
      present_at(incr, start, 1);
      present_at(wrap, start, 8);
      present_at(outside, start, out_offset);
    join
    items = {head, incr, wrap, outside};
    lines = 1 + 30 + 2;
    if (follow) begin
      present_at(after, start, out_offset + 1);
      items.push_back(after);
      lines++;
    end
    wait_done(items, what, complete);
    if (!complete) begin
      return;
    end
    sea_tb_report::info("test", $sformatf(
                        "%s: addresses taken at cycles %0d, %0d, %0d and %0d",
                        what,
                        head.issue_cycle - start,
                        incr.issue_cycle - start,
                        wrap.issue_cycle - start,
                        outside.issue_cycle - start
                        ));
    expect_read(head, OKAY, what);
    expect_read(incr, OKAY, what);
    expect_read(wrap, OKAY, what);
    expect_read(outside, DECERR, what);
    if (follow) begin
      expect_read(after, OKAY, what);
    end
    expect_no_request(outside_addr[AXI_ADDR_W-1:LINE_OFF_W], start, what);
    expect_lookups(earlier, lines, what);
  endtask

  // a WRAP read, a read outside the map and an in-map read, gap cycles apart
  task random_case(logic [AXI_ADDR_W-1:0] wrap_addr, logic [AXI_ADDR_W-1:0] outside_addr,
                   logic [AXI_ADDR_W-1:0] after_addr, bit cached, int unsigned gap, string what);
    sea_axi_item wrap;
    sea_axi_item outside;
    sea_axi_item after;
    sea_axi_item items[$];
    bit complete;
    logic [31:0] earlier;
    longint start;
    wrap = read_item(6'd2, 2'(AXI_BURST_WRAP), 3'd5, 8'd3, wrap_addr);
    outside = read_item(6'd3, 2'(AXI_BURST_INCR), 3'd5, 8'd1, outside_addr);
    after = read_item(6'd4, 2'(AXI_BURST_INCR), 3'd2, 8'd0, after_addr);
    touch_item(wrap);
    touch_item(after);
    if (cached) begin
      warm(wrap_addr[AXI_ADDR_W-1:LINE_OFF_W]);
      warm(wrap_addr[AXI_ADDR_W-1:LINE_OFF_W] - 1);
    end
    lookups(earlier);
    start_case(start);
    fork
      present_at(wrap, start, 0);
      present_at(outside, start, 1 + gap);
      present_at(after, start, 2 + 2 * gap);
    join
    items = {wrap, outside, after};
    wait_done(items, what, complete);
    if (!complete) begin
      return;
    end
    expect_read(wrap, OKAY, what);
    expect_read(outside, DECERR, what);
    expect_read(after, OKAY, what);
    expect_no_request(outside_addr[AXI_ADDR_W-1:LINE_OFF_W], start, what);
    expect_lookups(earlier, 3, what);
  endtask

  virtual task body();
    port = default_port(3);
    open_device_window();

    // the reported input: the read outside the map at t+37
    map_case(42'h209_c01c, 48'h0000_8268_e000, 48'h0000_c800_0700, 37, 1'b0, "reported input");

    // the same input with the read outside the map at other cycles, followed by an in-map read
    for (int unsigned offset = 9; offset <= 69; offset += 4) begin
      logic [LINE_ADDR_W-1:0] first_line;
      first_line = 42'h209_c01c + LINE_ADDR_W'(offset) * 42'h400;
      map_case(first_line, 48'h0000_8268_e000 + AXI_ADDR_W'(offset) * 48'h1_0000,
               48'h0000_c800_0700 + AXI_ADDR_W'(offset) * 48'h1000, offset, 1'b1, $sformatf(
               "outside read at t+%0d", offset));
    end

    // the random case: a WRAP read at 0xa80000e0, a read at 0xe8000000, an in-map read at
    // 0xa80000c4, with gaps of 0 to 7 cycles, the WRAP read's lines cached or not
    for (int unsigned gap = 0; gap < 8; gap++) begin
      for (int unsigned cached = 0; cached < 2; cached++) begin
        logic [AXI_ADDR_W-1:0] shift;
        shift = AXI_ADDR_W'(gap * 2 + cached) * 48'h10_0000;
        random_case(48'h0000_a800_00e0 + shift, 48'h0000_e800_0000 + shift,
                    48'h0000_a800_00c4 + shift, cached[0], gap, $sformatf(
                    "WRAP, outside, in-map reads %0d cycles apart, %s",
                    gap,
                    cached ? string'("cached") : string'("not cached")
                    ));
      end
    end

    env.final_readback(touched);
  endtask
endclass

// a WRAP write that comes back to its first line, behind an INCR write that holds the port's
// store slots
class sea_test_dir_wrap_write_slots_full extends sea_test_wrap_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  task write_case(logic [AXI_ADDR_W-1:0] incr_addr, int unsigned incr_lines,
                  logic [AXI_ADDR_W-1:0] wrap_addr, bit cached, string what);
    sea_axi_item incr;
    sea_axi_item wrap;
    sea_axi_item items[$];
    bit complete;
    longint start;
    incr = write_item(6'd1, 2'(AXI_BURST_INCR), 3'd5, 8'(incr_lines * 2 - 1), incr_addr);
    wrap = write_item(6'd2, 2'(AXI_BURST_WRAP), 3'd5, 8'd3, wrap_addr);
    touch_item(incr);
    touch_item(wrap);
    if (cached) begin
      warm(wrap_addr[AXI_ADDR_W-1:LINE_OFF_W]);
    end
    start_case(start);
    fork
      present_at(incr, start, 0);
      present_at(wrap, start, 1);
    join
    items = {incr, wrap};
    wait_done(items, what, complete);
    if (!complete) begin
      return;
    end
    sea_tb_report::info("test", $sformatf(
                        "%s: addresses taken at cycles %0d and %0d, B at %0d and %0d",
                        what,
                        incr.issue_cycle - start,
                        wrap.issue_cycle - start,
                        incr.complete_cycle - start,
                        wrap.complete_cycle - start
                        ));
    expect_write(incr, OKAY, what);
    expect_write(wrap, OKAY, what);
  endtask

  virtual task body();
    int unsigned counts[7] = '{16, 30, 31, 32, 33, 48, 64};
    port = default_port(2);
    foreach (counts[i]) begin
      for (int unsigned cached = 0; cached < 2; cached++) begin
        logic [AXI_ADDR_W-1:0] shift;
        shift = AXI_ADDR_W'(i * 2 + cached) * 48'h10_0000;
        write_case(48'h0000_8269_4000 + shift, counts[i], 48'h0000_8270_0a20 + shift, cached[0],
                   $sformatf(
                   "%0d-line INCR write, WRAP line %s",
                   counts[i],
                   cached ? string'("cached") : string'("not cached")
                   ));
      end
    end
    env.final_readback(touched);
  endtask
endclass

// a WRAP write whose return line is pending when a write outside the map arrives
class sea_test_dir_wrap_write_return_map extends sea_test_wrap_base;
  function new(sea_tb_env env);
    super.new(env);
  endfunction

  // ID 4 writes the WRAP write's first line, ID 1 a run of missing lines, ID 2 the WRAP write,
  // ID 3 a write outside the map at out_offset, then ID 5 writes and ID 6 reads an in-map line
  task map_case(logic [LINE_ADDR_W-1:0] first_line, logic [AXI_ADDR_W-1:0] incr_addr,
                logic [AXI_ADDR_W-1:0] outside_addr, int unsigned out_offset, string what);
    sea_axi_item head;
    sea_axi_item incr;
    sea_axi_item wrap;
    sea_axi_item outside;
    sea_axi_item after_write;
    sea_axi_item after_read;
    sea_axi_item items[$];
    bit complete;
    logic [31:0] earlier;
    longint start;
    head = write_item(6'd4, 2'(AXI_BURST_INCR), 3'd5, 8'd1, {first_line, 6'd0});
    incr = write_item(6'd1, 2'(AXI_BURST_INCR), 3'd5, 8'd59, incr_addr);
    wrap = write_item(6'd2, 2'(AXI_BURST_WRAP), 3'd5, 8'd3, {first_line, 6'd32});
    outside = write_item(6'd3, 2'(AXI_BURST_INCR), 3'd5, 8'd1, outside_addr);
    after_write = write_item(6'd5, 2'(AXI_BURST_INCR), 3'd2, 8'd0, {first_line + 2, 6'd8});
    after_read = read_item(6'd6, 2'(AXI_BURST_INCR), 3'd5, 8'd1, {first_line + 1, 6'd0});
    touch_item(head);
    touch_item(incr);
    touch_item(wrap);
    touch_item(after_write);
    warm(first_line);
    warm(first_line + 1);
    lookups(earlier);
    start_case(start);
    fork
      present_at(head, start, 0);
      present_at(incr, start, 1);
      present_at(wrap, start, 8);
      present_at(outside, start, out_offset);
      present_at(after_write, start, out_offset + 1);
      present_at(after_read, start, out_offset + 1);
    join
    items = {head, incr, wrap, outside, after_write, after_read};
    wait_done(items, what, complete);
    if (!complete) begin
      return;
    end
    sea_tb_report::info("test", $sformatf(
                        "%s: addresses taken at cycles %0d, %0d, %0d and %0d",
                        what,
                        head.issue_cycle - start,
                        incr.issue_cycle - start,
                        wrap.issue_cycle - start,
                        outside.issue_cycle - start
                        ));
    expect_write(head, OKAY, what);
    expect_write(incr, OKAY, what);
    expect_write(wrap, OKAY, what);
    expect_write(outside, DECERR, what);
    expect_write(after_write, OKAY, what);
    expect_read(after_read, OKAY, what);
    expect_no_request(outside_addr[AXI_ADDR_W-1:LINE_OFF_W], start, what);

    // the head and the WRAP write may merge into one request of the first line
    begin
      logic [31:0] later;
      lookups(later);
      void'(sea_tb_report::check(
          later - earlier inside {32'd34, 32'd35},
          "test",
          $sformatf(
              "%s: CNT_HIT + CNT_MISS rose by %0d, expected 34 or 35 line requests",
              what,
              later - earlier)
      ));
    end
  endtask

  virtual task body();
    port = default_port(3);
    open_device_window();
    // every cycle around the arrival of the WRAP write's last W beats, after the 62 beats ahead
    for (
        int unsigned offset = 9; offset <= 100; offset += (offset >= 57 && offset < 80) ? 1 : 4
    ) begin
      map_case(42'h209_c01c + LINE_ADDR_W'(offset) * 42'h400,
               48'h0000_8268_e000 + AXI_ADDR_W'(offset) * 48'h1_0000,
               48'h0000_c800_0700 + AXI_ADDR_W'(offset) * 48'h1000, offset, $sformatf(
               "outside write at t+%0d", offset));
    end
    env.final_readback(touched);
  endtask
endclass

// long INCR bursts from a few pages, short WRAP bursts from the upper half of their lines, the
// base mix on the same lines, and some of everything moved outside the map
class sea_wrap_traffic extends sea_traffic;
  logic [AXI_ADDR_W-1:0] pages[$];
  logic [AXI_ADDR_W-1:0] outside_base;
  int unsigned long_pct = 20;
  int unsigned wrap_pct = 25;
  int unsigned outside_pct = 6;
  int unsigned long_count;
  int unsigned wrap_back_count;
  int unsigned outside_count;

  function new(sea_tb_env env);
    super.new(env);
  endfunction

  function void fill_write(sea_axi_item item);
    for (int unsigned k = 0; k < item.beats(); k++) begin
      logic [AXI_STRB_W-1:0] strb;
      strb = item.beat_lanes(k);
      if ($urandom % 4 == 0) begin
        strb &= {$urandom, $urandom};
      end
      item.wdata.push_back(random_beat());
      item.wstrb.push_back(strb);
    end
  endfunction

  // 4 to 48 lines of one page, from any aligned offset
  function sea_axi_item make_long();
    sea_axi_item item;
    int unsigned bytes;
    int unsigned offset;
    int unsigned beats;
    int unsigned room;
    item = new();
    item.kind = $urandom % 2 ? AXI_READ : AXI_WRITE;
    item.stream = STREAM_ID_W'($urandom % 4);
    item.size = 3'($urandom_range(0, 5));
    bytes = 1 << item.size;
    offset = ($urandom % (64 * 24)) & ~(bytes - 1);
    beats = $urandom_range(4, 48) * LINE_BYTES / bytes;
    room = (4096 - offset) / bytes;
    if (beats > room) beats = room;
    if (beats > 256) beats = 256;
    item.len  = 8'(beats - 1);
    item.addr = pages[$urandom%pages.size()] + AXI_ADDR_W'(offset);
    if (item.kind == AXI_WRITE) begin
      fill_write(item);
    end
    return item;
  endfunction

  // 2 to 16 beats of any size, starting in the upper half of a line
  function sea_axi_item make_wrap();
    sea_axi_item item;
    int unsigned bytes;
    int unsigned offset;
    item = new();
    item.kind = $urandom % 2 ? AXI_READ : AXI_WRITE;
    item.stream = STREAM_ID_W'($urandom % 4);
    item.burst = 2'(AXI_BURST_WRAP);
    // most of them wider than a line, so that they come back to their first line
    if ($urandom % 4 != 0) begin
      item.size = 3'($urandom_range(3, 5));
      item.len = item.size == 3'd3 ? 8'd15 : item.size == 3'd4 ? 8'((8 << ($urandom % 2)) - 1) :
          8'((4 << ($urandom % 3)) - 1);
    end else begin
      item.size = 3'($urandom_range(0, 5));
      item.len  = 8'((2 << ($urandom % 4)) - 1);
    end
    bytes = 1 << item.size;
    offset = (32 + $urandom % 32) & ~(bytes - 1);
    item.addr = pages[$urandom%pages.size()] + AXI_ADDR_W'(($urandom % 64) * LINE_BYTES + offset);
    if (item.kind == AXI_WRITE) begin
      fill_write(item);
    end
    return item;
  endfunction

  virtual function sea_axi_item make_random();
    sea_axi_item item;
    int unsigned roll;
    roll = $urandom % 100;
    if (roll < long_pct) begin
      item = make_long();
      long_count++;
    end else if (roll < long_pct + wrap_pct) begin
      item = make_wrap();
      if (item.beats() << item.size > LINE_BYTES) begin
        wrap_back_count++;
      end
    end else begin
      item = super.make_random();
    end
    // the same page offset in a page outside the map keeps the burst legal
    if ($urandom % 100 < outside_pct) begin
      item.addr = outside_base + AXI_ADDR_W'($urandom % 16) * 4096 + (item.addr & 48'hfff);
      outside_count++;
    end
    return item;
  endfunction
endclass

class sea_test_rnd_wrap extends sea_test_base;
  localparam int unsigned PAGES = 12;
  int unsigned operations = 1600;
  sea_wrap_traffic traffic;

  function new(sea_tb_env env);
    super.new(env);
    budget = 1500000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b0;
    env.host.home.delay_max = '{400, 60, 400, 60};
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct  = 10;
      env.masters[p].aw_gap_pct  = 10;
      env.masters[p].rready_pct  = 85;
      env.masters[p].bready_pct  = 85;
      env.masters[p].queue_limit = 8;
      env.masters[p].max_reads   = 48;
      env.masters[p].max_writes  = 48;
    end
  endfunction

  virtual task body();
    traffic = new(env);
    // pages 64 KiB apart share their sets at every corner up to the default size, so the lines
    // keep missing; everything from 64 GiB up is outside the host window
    traffic.outside_base = 48'h0010_0000_0000;
    for (int unsigned page = 0; page < PAGES; page++) begin
      logic [AXI_ADDR_W-1:0] base;
      base = 48'h0000_0400_0000 + AXI_ADDR_W'(page) * 48'h1_0000;
      traffic.pages.push_back(base);
      for (int unsigned i = 0; i < 64; i++) begin
        traffic.lines.push_back(base[AXI_ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(i));
      end
    end
    for (int unsigned i = 0; i < 8; i++) begin
      traffic.burst_lines.push_back(traffic.lines[i]);
    end
    foreach (traffic.lines[i]) begin
      env.model.init_line(traffic.lines[i]);
      touch(traffic.lines[i]);
    end
    traffic.run(operations / env.ports);
    env.wait_ports_idle();
    sea_tb_report::info("rnd_wrap", $sformatf(
                        "%0d long bursts, %0d WRAP bursts back to their first line, %0d outside the map",
                        traffic.long_count,
                        traffic.wrap_back_count,
                        traffic.outside_count
                        ));
    void'(sea_tb_report::check(
        env.model.loads_checked > operations / 8 && traffic.long_count > 0 &&
                               traffic.wrap_back_count > 0 && traffic.outside_count > 0,
        "rnd_wrap",
        $sformatf(
            "thin run: %0d loads checked, %0d long bursts, %0d WRAP bursts back to their first line, %0d outside the map",
            env.model.loads_checked,
            traffic.long_count,
            traffic.wrap_back_count,
            traffic.outside_count)
    ));
    env.final_readback(touched);
  endtask
endclass
