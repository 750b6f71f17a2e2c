// master reads and writes of each device memory line, for directed checks
class sea_devmem_line_log extends sea_devmem_observer;
  int unsigned reads[devmem_line_t];
  int unsigned writes[devmem_line_t];
  int unsigned poisoned_writes[devmem_line_t];
  int unsigned partial_writes[devmem_line_t];

  virtual function void devmem_event(devmem_event_t item);
    case (item.kind)
      DEVMEM_READ_ISSUED: begin
        reads[item.line] = read_count(item.line) + 1;
      end
      DEVMEM_WRITE_ISSUED: begin
        writes[item.line] = write_count(item.line) + 1;
        if (item.poison) begin
          poisoned_writes[item.line] = poisoned_count(item.line) + 1;
        end
        if (item.strobes != '1) begin
          partial_writes[item.line] = partial_writes.exists(item.line) ?
              partial_writes[item.line] + 1 : 1;
        end
      end
      default: begin
      end
    endcase
  endfunction

  function int unsigned read_count(devmem_line_t line);
    return reads.exists(line) ? reads[line] : 0;
  endfunction

  function int unsigned write_count(devmem_line_t line);
    return writes.exists(line) ? writes[line] : 0;
  endfunction

  function int unsigned poisoned_count(devmem_line_t line);
    return poisoned_writes.exists(line) ? poisoned_writes[line] : 0;
  endfunction

  function int unsigned partial_count(devmem_line_t line);
    return partial_writes.exists(line) ? partial_writes[line] : 0;
  endfunction

  function void clear();
    reads.delete();
    writes.delete();
    poisoned_writes.delete();
    partial_writes.delete();
  endfunction
endclass

// directed steps shared by the device memory maintenance and walker tests
virtual class sea_test_dmaint_base extends sea_test_dbuild_base;
  sea_devmem_line_log line_log;

  function new(sea_tb_env env);
    super.new(env);
    line_log = new();
    devmem.observers.push_back(line_log);
  endfunction

  function devmem_line_t memory_line(logic [LINE_ADDR_W-1:0] line);
    return devmem_line_t'(device.offset_of(line) >> 6);
  endfunction

  // device requests on the link for a line since a cycle, a Retry not counted
  function int unsigned link_count(logic [LINE_ADDR_W-1:0] line, longint since,
                                   d2h_req_op_e ops[$]);
    int unsigned count;
    count = 0;
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since &&
          env.watch.requests[i].answer != HRSP_RETRY) begin
        foreach (ops[k]) begin
          if (env.watch.requests[i].op == ops[k]) begin
            count++;
          end
        end
      end
    end
    return count;
  endfunction

  function int unsigned link_fetches(logic [LINE_ADDR_W-1:0] line, longint since);
    return link_count(line, since, '{DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE});
  endfunction

  function int unsigned link_writebacks(logic [LINE_ADDR_W-1:0] line, longint since);
    return link_count(line, since, '{DREQ_WB_CLEAN, DREQ_DIRTY_EVICT});
  endfunction

  task read_counter(logic [APB_ADDR_W-1:0] offset, output longint value);
    logic [31:0] data;
    env.apb.read_ok(offset, data);
    value = longint'(data);
  endtask
endclass

// clean, clean-invalidate and invalidate of dirty device memory lines in device bias and in
// host bias, and a clean-invalidate of a dirty line with a double-bit data error
class sea_test_dir_maint_devmem extends sea_test_dmaint_base;
  localparam int unsigned LINES = 4;
  sea_maint_driver maint;

  function new(sea_tb_env env);
    super.new(env);
    budget = 600000;
    // page 0 device bias, page 1 host bias
    initial_bias = 8'b0000_0001;
    maint = new(env);
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
    env.host.home.snoop_race_percent = 0;
  endfunction

  // every line of the group dirty, each with data kept by the test
  task dirty_lines(logic [LINE_ADDR_W-1:0] first, ref logic [LINE_W-1:0] data[LINES]);
    sea_axi_item item;
    for (int unsigned i = 0; i < LINES; i++) begin
      env.model.init_line(first + LINE_ADDR_W'(i));
      data[i] = random_line();
      store_line(port_of(i), first + LINE_ADDR_W'(i), data[i], item);
      void'(sea_tb_report::check(
          item.bresp == 2'(RESP_OKAY),
          "dir_maint_devmem",
          $sformatf(
              "store to line 0x%0h answered %0d", first + LINE_ADDR_W'(i), item.bresp)
      ));
    end
  endtask

  task run_command(maint_op_e op, logic [LINE_ADDR_W-1:0] first, int unsigned count, string what);
    bit done;
    maint.program_range(first, count);
    maint.start_checked(op, 1'b0, what);
    maint.wait_done(what, 4000, done);
  endtask

  // each line written once to device memory, whole and unpoisoned, with the stored data, and
  // nothing sent to the home; CNT_WRITEBACK counts the lines
  task expect_written(logic [LINE_ADDR_W-1:0] first, logic [LINE_W-1:0] data[LINES], longint since,
                      longint writebacks_before, string what);
    longint writebacks_after;
    read_counter(REG_CNT_WRITEBACK, writebacks_after);
    void'(sea_tb_report::check(
        writebacks_after - writebacks_before == LINES,
        "dir_maint_devmem",
        $sformatf(
            "%s: CNT_WRITEBACK rose by %0d for %0d dirty lines",
            what,
            writebacks_after - writebacks_before,
            LINES)
    ));
    for (int unsigned i = 0; i < LINES; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      devmem_line_t key;
      line = first + LINE_ADDR_W'(i);
      key  = memory_line(line);
      void'(sea_tb_report::check(
          line_log.write_count(
              key
          ) == 1 && line_log.poisoned_count(
              key
          ) == 0 && line_log.partial_count(
              key
          ) == 0,
          "dir_maint_devmem",
          $sformatf(
              "%s: line 0x%0h written %0d times to device memory (%0d poisoned, %0d partial)",
              what,
              line,
              line_log.write_count(
                  key
              ),
              line_log.poisoned_count(
                  key
              ),
              line_log.partial_count(
                  key
              ))
      ));
      void'(sea_tb_report::check(
          devmem.read_line(
              key
          ) == data[i] && !devmem.line_poisoned(
              key
          ),
          "dir_maint_devmem",
          $sformatf(
              "%s: device memory of line 0x%0h is not the stored line", what, line)
      ));
      void'(sea_tb_report::check(
          link_writebacks(
              line, since
          ) == 0,
          "dir_maint_devmem",
          $sformatf(
              "%s: line 0x%0h sent %0d writebacks to the home",
              what,
              line,
              link_writebacks(
                  line, since
              ))
      ));
      env.model.check_image(line, devmem.read_line(key), {what, ": device memory"});
    end
  endtask

  // a load that must return exactly this line, and whether it fetched the line
  task reload(int unsigned port, logic [LINE_ADDR_W-1:0] line, logic [LINE_W-1:0] value, bit fetch,
              string what);
    sea_axi_item item;
    longint since;
    int unsigned reads_before;
    int unsigned fetched;
    since = longint'(sea_tb_report::cycle);
    reads_before = line_log.read_count(memory_line(line));
    load_line(port, line, item);
    // a host-bias line comes through the home, whose HostRd reads device memory as well
    fetched = link_fetches(line, since);
    if (device.device_side(device.page_of(line))) begin
      fetched += line_log.read_count(memory_line(line)) - reads_before;
    end
    void'(sea_tb_report::check(
        item.rresp.size() == 2 && item.rresp[0] == 2'(RESP_OKAY) &&
            {item.rdata[1], item.rdata[0]} == value,
        "dir_maint_devmem",
        $sformatf(
            "%s: line 0x%0h read back other data than expected", what, line)
    ));
    void'(sea_tb_report::check(
        fetch ? fetched == 1 : fetched == 0,
        "dir_maint_devmem",
        $sformatf(
            "%s: line 0x%0h fetched %0d times on reload, expected %0d", what, line, fetched, fetch)
    ));
  endtask

  // the invalidated lines read the device memory value afterwards; the model learns the drop
  task invalidate(logic [LINE_ADDR_W-1:0] first, string what,
                  output logic [LINE_W-1:0] memory_value[LINES]);
    sea_mem_op drops[$];
    longint started;
    bit done;
    started = longint'(sea_tb_report::cycle);
    for (int unsigned i = 0; i < LINES; i++) begin
      memory_value[i] = devmem.read_line(memory_line(first + LINE_ADDR_W'(i)));
      drops.push_back(maint.outcome.add_drop(
                      first + LINE_ADDR_W'(i), memory_value[i], 1'b1, 1'b0, started));
    end
    maint.program_range(first, LINES);
    maint.start_checked(MAINT_INV, 1'b0, what);
    maint.wait_done(what, 4000, done);
    foreach (drops[i]) begin
      drops[i].pending = 1'b0;
      drops[i].complete_cycle = longint'(sea_tb_report::cycle);
      maint.outcome.count_words(first + LINE_ADDR_W'(i), memory_value[i]);
    end
    env.model.retry_deferred(1'b0);
  endtask

  task one_bias(int unsigned page, string bias);
    logic [LINE_W-1:0] data[LINES];
    logic [LINE_W-1:0] memory_value[LINES];
    logic [LINE_ADDR_W-1:0] first;
    sea_axi_item item;
    longint since;
    longint writebacks_before;
    string what;

    // clean: written to device memory, kept valid and writable
    first = device_line(page, 1);
    what  = {bias, " bias clean"};
    dirty_lines(first, data);
    line_log.clear();
    since = longint'(sea_tb_report::cycle);
    read_counter(REG_CNT_WRITEBACK, writebacks_before);
    run_command(MAINT_CLEAN, first, LINES, what);
    expect_written(first, data, since, writebacks_before, what);
    for (int unsigned i = 0; i < LINES; i++) begin
      reload(port_of(i + 1), first + LINE_ADDR_W'(i), data[i], 1'b0, what);
    end
    since = longint'(sea_tb_report::cycle);
    line_log.clear();
    store_line(port_of(0), first, random_line(), item);
    void'(sea_tb_report::check(
        link_fetches(
            first, since
        ) == 0 && line_log.read_count(
            memory_line(first)
        ) == 0,
        "dir_maint_devmem",
        $sformatf(
            "%s: a store to cleaned line 0x%0h fetched it again", what, first)
    ));

    // clean-invalidate: written, then missed on reload
    first = device_line(page, 9);
    what  = {bias, " bias clean-invalidate"};
    dirty_lines(first, data);
    line_log.clear();
    since = longint'(sea_tb_report::cycle);
    read_counter(REG_CNT_WRITEBACK, writebacks_before);
    run_command(MAINT_CLEAN_INV, first, LINES, what);
    expect_written(first, data, since, writebacks_before, what);
    for (int unsigned i = 0; i < LINES; i++) begin
      reload(port_of(i + 1), first + LINE_ADDR_W'(i), data[i], 1'b1, what);
    end

    // invalidate: nothing written, the old device memory value is read again
    first = device_line(page, 17);
    what  = {bias, " bias invalidate"};
    dirty_lines(first, data);
    line_log.clear();
    since = longint'(sea_tb_report::cycle);
    invalidate(first, what, memory_value);
    for (int unsigned i = 0; i < LINES; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = first + LINE_ADDR_W'(i);
      void'(sea_tb_report::check(
          line_log.write_count(
              memory_line(line)
          ) == 0 && link_writebacks(
              line, since
          ) == 0 && devmem.read_line(
              memory_line(line)
          ) == memory_value[i],
          "dir_maint_devmem",
          $sformatf(
              "%s: line 0x%0h written back (%0d device memory writes)",
              what,
              line,
              line_log.write_count(
                  memory_line(line)
              ))
      ));
      reload(port_of(i + 1), line, memory_value[i], 1'b1, what);
    end
  endtask

  // a double-bit error in a dirty line: the clean-invalidate writes it poisoned and logs it
  task poisoned_line(int unsigned page, string bias);
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_W-1:0] data;
    logic [31:0] ue_before;
    logic [31:0] ce;
    logic [31:0] ue;
    sea_axi_item item;
    int unsigned word;
    bit applied;
    string what;
    line = device_line(page, 30);
    what = {bias, " bias poisoned clean-invalidate"};
    word = $urandom % WORDS_PER_LINE;
    env.model.init_line(line);
    store_line(port_of(0), line, random_line(), item);
    clear_error_log();
    error_counts(ce, ue_before);
    inject(1'b1, 1'b1, 1'b0, 3, 17, env.bank_of(line), word);
    data = random_line();
    store_line(port_of(1), line, data, item);
    wait_injected(applied);
    void'(sea_tb_report::check(applied, "dir_maint_devmem", {what, ": injection never applied"}));
    line_log.clear();
    run_command(MAINT_CLEAN_INV, line, 1, what);
    void'(sea_tb_report::check(
        line_log.write_count(
            memory_line(line)
        ) == 1 && line_log.poisoned_count(
            memory_line(line)
        ) == 1 && devmem.line_poisoned(
            memory_line(line)
        ),
        "dir_maint_devmem",
        $sformatf(
            "%s: %0d device memory writes of line 0x%0h, %0d poisoned, image poison %0d",
            what,
            line_log.write_count(
                memory_line(line)
            ),
            line,
            line_log.poisoned_count(
                memory_line(line)
            ),
            devmem.line_poisoned(
                memory_line(line)
            ))
    ));
    expect_error_record(ERR_DATA_UE, line, what);
    error_counts(ce, ue);
    void'(sea_tb_report::check(
        ue == ue_before + 1,
        "dir_maint_devmem",
        $sformatf(
            "%s: ERR_UE_COUNT went %0d to %0d", what, ue_before, ue)
    ));

    // the poison stays with the data: a reload gets SLVERR
    item = env.load_item({line, 6'd0}, 2);
    item.allowed_resp.push_back(2'(RESP_SLVERR));
    env.run_item(port_of(2), item);
    void'(sea_tb_report::check(
        item.rresp.size() != 0 && item.rresp[0] == 2'(RESP_SLVERR),
        "dir_maint_devmem",
        $sformatf(
            "%s: reload of the poisoned line answered %0d", what, item.rresp[0])
    ));
    clear_error_log();
  endtask

  virtual task body();
    open_device_window();
    maint.start();
    one_bias(0, "device");
    one_bias(1, "host");
    poisoned_line(0, "device");
    poisoned_line(1, "host");
    void'(sea_tb_report::check(
        maint.failed_commands == 0,
        "dir_maint_devmem",
        $sformatf(
            "%0d commands did not finish", maint.failed_commands)
    ));
    finish();
  endtask
endclass

// a walker hint whose node points into a host-bias page, a device-bias page, far outside
// the map and just past the device window
class sea_test_dir_walker_host_bias extends sea_test_dmaint_base;
  localparam logic [LINE_ADDR_W-1:0] UNMAPPED = LINE_ADDR_W'(48'h7000_0000_0000 >> LINE_OFF_W);

  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
    // page 0 device bias, page 1 host bias
    initial_bias = 8'b0000_0001;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
    env.host.home.snoop_race_percent = 0;
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = 100;
  endfunction

  // walkers on, strides off, the longest idle timeout
  task walkers_on();
    logic [31:0] value;
    int unsigned reserve;
    reserve = sea_tb_cfg::mshrs / sea_tb_cfg::banks > 4 ? 4 : sea_tb_cfg::mshrs / sea_tb_cfg::banks - 1;
    value = '0;
    value[1] = 1'b1;
    value[11:4] = 8'(reserve);
    value[23:16] = 8'd255;
    env.apb.write_ok(REG_PF_CTRL, value);
  endtask

  function sea_axi_item hint_item(logic [LINE_ADDR_W-1:0] base, int unsigned offsets,
                                  int unsigned depth);
    sea_axi_item item;
    logic [AXI_DATA_W-1:0] data;
    item = new();
    item.kind = AXI_HINT;
    item.opcode = WOP_HINT;
    item.addr = '0;
    item.len = 8'd0;
    item.size = 3'd5;
    item.burst = 2'(AXI_BURST_INCR);
    item.stream = STREAM_ID_W'(1);
    data = '0;
    data[63:0] = 64'({base, 6'd0});
    for (int unsigned i = 0; i < offsets; i++) begin
      data[64+16*i+:16] = 16'(8 * i);
    end
    data[130:128] = 3'(offsets);
    data[139:136] = 4'(depth);
    item.wdata.push_back(data);
    item.wstrb.push_back('1);
    return item;
  endfunction

  virtual task body();
    logic [LINE_ADDR_W-1:0] root;
    logic [LINE_ADDR_W-1:0] host_bias;
    logic [LINE_ADDR_W-1:0] device_bias;
    logic [LINE_ADDR_W-1:0] past_window;
    line_data_t node;
    line_data_t root_data;
    sea_axi_item item;
    longint since;
    longint dropped_before;
    longint dropped_after;
    longint issued_before;
    longint issued_after;
    int unsigned grants_before;
    int unsigned reads;
    int unsigned host_bias_reads;
    int unsigned device_bias_reads;

    // root node in host memory; its four pointer words lead to a host-bias line, far outside
    // the map, a device-bias line and the first page past the device window
    root = fresh_line(7, 0);
    host_bias = device_line(1, 5);
    device_bias = device_line(0, 9);
    past_window = (LINE_ADDR_W'(DEV_BASE + DEV_PAGES) << 6) + LINE_ADDR_W'(3);
    root_data = line_data_t'(random_line());
    root_data[63:0] = 64'({host_bias, 6'd0});
    root_data[127:64] = 64'({UNMAPPED, 6'd0});
    root_data[191:128] = 64'({device_bias, 6'd0});
    root_data[255:192] = 64'({past_window, 6'd0});
    env.host.home.write_memory(line_t'(root), root_data, 1'b0);

    // the two nodes in device memory end their branches
    for (int unsigned i = 0; i < 4; i++) begin
      devmem.write_word(device.offset_of(host_bias) + 8 * i, 64'd0);
      devmem.write_word(device.offset_of(device_bias) + 8 * i, 64'd0);
    end
    env.model.init_line(root);
    env.model.init_line(host_bias);
    env.model.init_line(device_bias);
    touch(root);
    touch(host_bias);
    touch(device_bias);

    open_device_window();
    walkers_on();
    env.wait_cycles(20);
    read_counter(REG_CNT_PF_DROPPED, dropped_before);
    read_counter(REG_CNT_PF_ISSUED, issued_before);
    grants_before = device.read_grants;
    line_log.clear();
    since = longint'(sea_tb_report::cycle);
    item  = hint_item(root, 4, 15);
    env.run_item(0, item);
    void'(sea_tb_report::check(
        item.bresp == 2'(RESP_OKAY),
        "dir_walker_host_bias",
        $sformatf(
            "hint answered %0d", item.bresp)
    ));

    // the walk is done once both nodes are read and the link and master are quiet
    for (int unsigned i = 0; i < 60; i++) begin
      env.wait_cycles(50);
      if (link_fetches(
              host_bias, since
          ) != 0 && line_log.read_count(
              memory_line(device_bias)
          ) != 0) begin
        break;
      end
    end
    env.wait_cycles(600);
    read_counter(REG_CNT_PF_DROPPED, dropped_after);
    read_counter(REG_CNT_PF_ISSUED, issued_after);

    // the host-bias node went through the home, read from device memory only by its HostRd
    host_bias_reads = line_log.read_count(memory_line(host_bias));
    void'(sea_tb_report::check(
        link_count(
            host_bias, since, '{DREQ_RD_SHARED}
        ) == 1 && link_count(
            host_bias, since, '{DREQ_RD_OWN, DREQ_UPGRADE}
        ) == 0,
        "dir_walker_host_bias",
        $sformatf(
            "host-bias node: %0d RdShared, %0d other requests on the link",
            link_count(
                host_bias, since, '{DREQ_RD_SHARED}
            ),
            link_count(
                host_bias, since, '{DREQ_RD_OWN, DREQ_UPGRADE}
            ))
    ));
    void'(sea_tb_report::check(
        host_bias_reads == device.read_grants - grants_before && host_bias_reads <= 1,
        "dir_walker_host_bias",
        $sformatf(
            "host-bias node: %0d device memory reads, %0d grants read by HostRd",
            host_bias_reads,
            device.read_grants - grants_before)
    ));

    // the device-bias node was read from device memory directly
    device_bias_reads = line_log.read_count(memory_line(device_bias));
    void'(sea_tb_report::check(
        device_bias_reads == 1 && link_fetches(
            device_bias, since
        ) == 0,
        "dir_walker_host_bias",
        $sformatf(
            "device-bias node: %0d device memory reads, %0d link requests",
            device_bias_reads,
            link_fetches(
                device_bias, since
            ))
    ));

    // both pointers outside the map dropped, counted and never read
    reads = line_log.read_count(memory_line(past_window));
    void'(sea_tb_report::check(
        link_fetches(
            UNMAPPED, since
        ) == 0 && link_fetches(
            past_window, since
        ) == 0 && reads == 0,
        "dir_walker_host_bias",
        $sformatf(
            "unmapped pointers: %0d and %0d link requests, %0d device memory reads",
            link_fetches(
                UNMAPPED, since
            ),
            link_fetches(
                past_window, since
            ),
            reads)
    ));
    void'(sea_tb_report::check(
        dropped_after - dropped_before == 2,
        "dir_walker_host_bias",
        $sformatf(
            "CNT_PF_DROPPED went %0d to %0d for two unmapped pointers",
            dropped_before,
            dropped_after)
    ));

    // root probe, host-bias and device-bias node: three MSHRs, each read once
    reads = link_count(root, since, '{DREQ_RD_SHARED}) +
        link_count(host_bias, since, '{DREQ_RD_SHARED}) + device_bias_reads;
    void'(sea_tb_report::check(
        issued_after - issued_before == longint'(reads) && reads == 3,
        "dir_walker_host_bias",
        $sformatf(
            "CNT_PF_ISSUED rose by %0d, %0d prefetch reads seen, expected 3",
            issued_after - issued_before,
            reads)
    ));

    // the prefetched nodes are present and unchanged: loads hit and match the model
    since = longint'(sea_tb_report::cycle);
    line_log.clear();
    load_line(1 % env.ports, root, item);
    void'(sea_tb_report::check(
        {item.rdata[1], item.rdata[0]} == root_data,
        "dir_walker_host_bias",
        "root node read back other data than written"
    ));
    load_line(1 % env.ports, host_bias, item);
    node = devmem.read_line(memory_line(host_bias));
    void'(sea_tb_report::check(
        {item.rdata[1], item.rdata[0]} == node,
        "dir_walker_host_bias",
        "host-bias node read back other data than device memory holds"
    ));
    load_line(1 % env.ports, device_bias, item);
    node = devmem.read_line(memory_line(device_bias));
    void'(sea_tb_report::check(
        {item.rdata[1], item.rdata[0]} == node,
        "dir_walker_host_bias",
        "device-bias node read back other data than device memory holds"
    ));
    void'(sea_tb_report::check(
        link_fetches(
            root, since
        ) + link_fetches(
            host_bias, since
        ) + link_fetches(
            device_bias, since
        ) + line_log.read_count(
            memory_line(host_bias)
        ) + line_log.read_count(
            memory_line(device_bias)
        ) == 0,
        "dir_walker_host_bias",
        "a load of a prefetched node fetched its line again"
    ));
    finish();
  endtask
endclass

// device memory for the random suite: the window and table of the D tests, and a share of the
// pool on pages of both biases
class sea_device_window;
  localparam logic [PAGE_W-1:0] DEV_BASE = PAGE_W'(36'h20_0000);
  localparam int unsigned DEV_PAGES = 8;
  localparam longint unsigned TABLE_OFFSET = 64'h10_0000;
  // pages 0 and 2 in device bias, 1 and 3 in host bias
  localparam bit [DEV_PAGES-1:0] INITIAL_BIAS = 8'b0000_0101;

  sea_tb_env env;
  sea_devmem_model devmem;
  sea_home_device device;
  sea_devmem_bias_observer observer;
  sea_devmem_poison_observer poison_observer;
  sea_dbuild_source source;

  function new(sea_tb_env env);
    this.env = env;
    devmem   = sea_devmem_vifs::model;
    if (devmem == null) begin
      sea_tb_report::error("dbuild", "device memory traffic in a build without device memory");
      devmem = new(sea_devmem_vifs::devmem, env.seed);
    end
    device   = env.host.attach_device(DEV_BASE, DEV_BASE + DEV_PAGES, TABLE_OFFSET);
    observer = new(device);
    devmem.observers.push_back(observer);
    poison_observer = new(env.model, device);
    devmem.observers.push_back(poison_observer);
    source = new(env.host.home, device, devmem);
    env.model.source = source;
    env.model.window_limit = DEV_BASE + DEV_PAGES;
  endfunction

  function logic [LINE_ADDR_W-1:0] line(int unsigned page, int unsigned index);
    return (LINE_ADDR_W'(DEV_BASE + page) << 6) + LINE_ADDR_W'(index);
  endfunction

  task open();
    devmem.write_word(TABLE_OFFSET, 64'(INITIAL_BIAS));
    for (int page = 0; page < DEV_PAGES; page++) begin
      device.set_table(DEV_BASE + page, INITIAL_BIAS[page]);
    end
    env.apb.write_ok(REG_BIAS_BASE_LO, 32'(TABLE_OFFSET));
    env.apb.write_ok(REG_BIAS_BASE_HI, 32'(TABLE_OFFSET >> 32));
    env.apb.write_ok(REG_DEV_BASE_LO, 32'(DEV_BASE));
    env.apb.write_ok(REG_DEV_BASE_HI, 32'(DEV_BASE >> 32));
    env.apb.write_ok(REG_DEV_LIMIT_LO, 32'(DEV_BASE + DEV_PAGES));
    env.apb.write_ok(REG_DEV_LIMIT_HI, 32'((DEV_BASE + DEV_PAGES) >> 32));
  endtask

  // four lines of each of the first four pages, spread over the banks and sets
  function void add_lines(ref logic [LINE_ADDR_W-1:0] lines[$]);
    for (int unsigned page = 0; page < 4; page++) begin
      for (int unsigned i = 0; i < 4; i++) begin
        lines.push_back(line(page, (i * 17 + page * 5) % 64));
      end
    end
  endfunction

  // device memory against the model for every touched device line, after the peer gives its
  // modified copies back
  task finish(logic [LINE_ADDR_W-1:0] touched[$], string test);
    int unsigned device_lines;
    env.quiesce();
    foreach (touched[i]) begin
      if (device.owns(touched[i]) && env.host.peer.state_of(touched[i]) == MESI_M) begin
        env.host.peer.recall(touched[i], 1'b0);
      end
    end
    env.quiesce();
    device_lines = 0;
    foreach (touched[i]) begin
      devmem_line_t key;
      if (!device.owns(touched[i])) begin
        continue;
      end
      device_lines++;
      key = devmem_line_t'(device.offset_of(touched[i]) >> 6);
      if (!devmem.line_poisoned(key)) begin
        env.model.check_image(touched[i], devmem.read_line(key), "device memory");
      end
    end
    devmem.final_report();
    sea_tb_report::info("devmem", devmem.statistics());
    void'(sea_tb_report::check(
        devmem.violations == 0 && device.violations == 0 && device_lines >= 16 &&
            device.direct_max > 0 && device.host_reads > 0,
        test,
        $sformatf(
            "device memory: %0d violations, %0d bias violations, %0d lines, %0d device-bias lines held at most, %0d HostRd",
            devmem.violations,
            device.violations,
            device_lines,
            device.direct_max,
            device.host_reads)
    ));
  endtask
endclass

// an H random suite in the D build, with device memory lines of both biases in its pool
class sea_test_dmixed #(
    type BASE = sea_test_rnd_coherence
) extends BASE;
  sea_device_window window;
  string mixed_name;

  function new(sea_tb_env env, string name);
    super.new(env);
    mixed_name = name;
    window = new(env);
  endfunction

  virtual function void build_pool();
    super.build_pool();
    window.add_lines(traffic.lines);
    foreach (traffic.lines[i]) begin
      env.model.init_line(traffic.lines[i]);
      touch(traffic.lines[i]);
    end
  endfunction

  // page 0 stays the engines' own, in device bias for the whole run; the second agent's
  // accesses flip page 2 to host bias early on
  virtual function void share_pool();
    logic [LINE_ADDR_W-1:0] lines[$];
    foreach (traffic.lines[i]) begin
      if (window.device.page_of(traffic.lines[i]) != window.DEV_BASE) begin
        lines.push_back(traffic.lines[i]);
      end
    end
    env.host.peer.set_pool(lines);
  endfunction

  virtual task body();
    window.open();
    super.body();
    window.finish(touched, mixed_name);
  endtask
endclass

// a maintenance clean over a page whose flip to host bias has set its mark, with engine requests
// to the page held by the mark and filling the wait buffer: the flip's own operations must still
// get a wait entry and the bank, so the flip, the clean and the requests all finish
class sea_test_dir_maint_flip extends sea_test_dmaint_base;
  localparam int unsigned PAGE = 2;
  localparam int unsigned REQUESTS = 40;
  localparam int unsigned TARGETS = 16;
  sea_maint_driver maint;

  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
    initial_bias = 8'b0000_0100;
    maint = new(env);
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
    env.host.home.snoop_race_percent = 0;
  endfunction

  virtual task body();
    sea_axi_item items[$];
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    longint started;
    longint unsigned flip_done;
    bit done;
    open_device_window();
    maint.start();

    // the flip's table read is slow, so the engine misses meet its mark and are held unsent
    devmem.read_latency = 1500;
    flip(PAGE, 1'b0, started);
    env.wait_cycles(20);
    for (int unsigned i = 0; i < REQUESTS; i++) begin
      line = device_line(PAGE, i % TARGETS);
      if (i % 5 == 4) begin
        item = env.store_item({line, 6'd0}, random_beat());
      end else begin
        item = env.load_item({line, 6'd0}, 2);
      end
      items.push_back(item);
      touch(line);
    end

    // the port stops taking requests once the wait buffer is full, so they are posted apart
    fork
      foreach (items[i]) begin
        env.masters[port_of(i)].post(items[i]);
      end
    join_none
    env.wait_cycles(300);

    // the clean meets the held misses first and waits on them until the flip ends
    maint.program_range(device_line(PAGE, 0), 64);
    maint.start_checked(MAINT_CLEAN, 1'b0, "clean of the page under its flip");
    wait_flip(20000);
    flip_done = longint'(sea_tb_report::cycle) - started;
    devmem.read_latency = LATENCY;
    maint.wait_done("clean of the page under its flip", 6000, done);
    foreach (items[i]) begin
      items[i].wait_done();
    end
    void'(sea_tb_report::check(
        !table_bit(PAGE), "dir_maint_flip", "the table still shows device bias"
    ));
    void'(sea_tb_report::check(
        done && maint.failed_commands == 0,
        "dir_maint_flip",
        "the clean did not finish after the flip"
    ));
    figure("flip under a maintenance clean", real'(flip_done), "cycles");
    finish();
  endtask
endclass

// rnd_maint in the D build: device memory lines of both biases join the pool, every third
// command works on a device memory page, and software flips of those pages run meanwhile
class sea_test_rnd_dmaint extends sea_test_rnd_maint;
  // a command that meets a flip waits for the flip's end, which the range bound leaves out
  localparam longint unsigned FLIP_ALLOWANCE = 20000;

  sea_device_window window;
  bit running;
  bit flipping;
  int unsigned flips;
  int unsigned device_commands;

  function new(sea_tb_env env);
    super.new(env);
    window = new(env);
    maint.outcome.device = window.device;
    maint.outcome.devmem = window.devmem;
  endfunction

  virtual function void configure();
    super.configure();
    window.devmem.extra_percent = 30;
    window.devmem.extra_max = 60;
  endfunction

  virtual function void build_pool();
    super.build_pool();
    window.add_lines(traffic.lines);
    foreach (traffic.lines[i]) begin
      env.model.init_line(traffic.lines[i]);
      touch(traffic.lines[i]);
    end
  endfunction

  // page 0 stays the engines' own, in device bias for the whole run
  virtual function void share_pool();
    logic [LINE_ADDR_W-1:0] lines[$];
    foreach (traffic.lines[i]) begin
      if (window.device.page_of(traffic.lines[i]) != window.DEV_BASE) begin
        lines.push_back(traffic.lines[i]);
      end
    end
    env.host.peer.set_pool(lines);
  endfunction

  // a flip's operations go first, T_line each for its lines in a bank, and a device memory
  // range can wait for the flip of its page
  virtual function longint unsigned range_limit(logic [LINE_ADDR_W-1:0] first,
                                                longint unsigned count);
    longint unsigned limit;
    limit = super.range_limit(first, count) + 24 * ((64 + sea_tb_cfg::banks - 1) / sea_tb_cfg::banks);
    if (window.device.owns(first)) begin
      limit += FLIP_ALLOWANCE;
    end
    return limit;
  endfunction

  function bit table_bit(int unsigned page);
    return window.devmem.read_word(window.TABLE_OFFSET + 8 * (page / 64)) [page%64];
  endfunction

  // a host request to the page is in the device, so a host-triggered flip may run on it
  function bit host_busy(int unsigned page);
    foreach (window.device.requests[tag]) begin
      if (window.device.requests[tag].sent && window.device.page_of(
              window.device.requests[tag].line
          ) == window.DEV_BASE + page) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // software flips of pages 1 to 3, both directions, one at a time
  task flipper();
    int unsigned page;
    logic [31:0] status;
    bit finished;
    while (running) begin
      env.wait_cycles($urandom_range(800, 300));
      if (!running) begin
        break;
      end
      page = $urandom_range(3, 1);
      for (int unsigned tries = 0; tries < 3 && host_busy(page); tries++) begin
        page = page % 3 + 1;
      end
      env.apb.write_ok(REG_FLIP_PAGE_LO, 32'(window.DEV_BASE + page));
      env.apb.write_ok(REG_FLIP_PAGE_HI, 32'((window.DEV_BASE + page) >> 32));
      env.apb.write_ok(REG_FLIP_CMD, {1'b1, 30'd0, !table_bit(page)});
      finished = 1'b0;
      repeat (FLIP_ALLOWANCE / 8) begin
        env.apb.read_ok(REG_FLIP_STATUS, status);
        if (status[1]) begin
          finished = 1'b1;
          break;
        end
        env.wait_cycles(8);
      end
      void'(sea_tb_report::check(
          finished && !status[2],
          "rnd_maint",
          $sformatf(
              "software flip of page %0d: FLIP_STATUS 0x%0h", page, status)
      ));
      env.apb.write_ok(REG_FLIP_STATUS, 32'h6);
      flips++;
    end
    flipping = 1'b0;
  endtask

  virtual task random_command(int unsigned index);
    logic [LINE_ADDR_W-1:0] first;
    longint unsigned count;
    maint_op_e op;
    bit done;
    string what;
    if (index % 3 != 2) begin
      super.random_command(index);
      return;
    end

    // a whole page, or a few lines from a pool line of the page
    op = maint_op_e'(1 + (index / 3) % 3);
    first = window.line($urandom_range(3), 0);
    if ($urandom % 2 == 0) begin
      count = 64;
      what  = $sformatf("command %0d %s on a device memory page", index, op.name());
    end else begin
      first += LINE_ADDR_W'(($urandom_range(3) * 17 + (first >> 6) % 4 * 5) % 64);
      count = $urandom_range(1, 4);
      if ((first % 64) + count > 64) begin
        count = 64 - first % 64;
      end
      what = $sformatf("command %0d %s on device memory lines", index, op.name());
    end
    maint.run_range_within(op, first, count, range_limit(first, count), what, done);
    if (done) begin
      device_commands++;
    end
  endtask

  virtual task body();
    window.open();
    running  = 1'b1;
    flipping = 1'b1;
    fork
      flipper();
    join_none
    super.body();
    running = 1'b0;
    while (flipping) begin
      env.wait_cycles(1);
    end
    window.finish(touched, "rnd_maint");
    void'(sea_tb_report::check(
        device_commands > 3 && flips > 3,
        "rnd_maint",
        $sformatf(
            "thin run: %0d commands on device memory, %0d software flips", device_commands, flips)
    ));
  endtask
endclass
