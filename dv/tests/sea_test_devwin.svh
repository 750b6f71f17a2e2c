// every address the master presents, read or write
class sea_devmem_address_log extends sea_devmem_observer;
  devmem_event_t addresses[$];

  virtual function void devmem_event(devmem_event_t item);
    if (item.kind inside {DEVMEM_READ_ISSUED, DEVMEM_WRITE_PRESENTED}) begin
      addresses.push_back(item);
    end
  endfunction
endclass

// DEV_LIMIT 16 pages past DEV_BASE + 2^24 and the host window on those 16 pages: the pages are
// host memory, so loads, stores, a fetch-add and a clean-invalidate of their lines reach the
// home alone and device memory sees no access
class sea_test_dir_dev_window_host extends sea_test_base;
  localparam logic [PAGE_W-1:0] DEV_BASE = PAGE_W'(36'h200_0000);
  localparam logic [PAGE_W-1:0] DEV_END = DEV_BASE + PAGE_W'(36'h100_0000);
  localparam logic [PAGE_W-1:0] DEV_LIMIT = DEV_END + PAGE_W'(16);
  localparam logic [PAGE_W-1:0] HOST_BASE = DEV_END;
  localparam logic [PAGE_W-1:0] HOST_LIMIT = DEV_END + PAGE_W'(16);
  localparam longint unsigned TABLE_OFFSET = 64'h400_0000;
  localparam int unsigned PAGES = 4;
  localparam int unsigned LINE_IN_PAGE = 3;
  localparam int unsigned FETCH_ADD_BYTE = 8;
  localparam logic [63:0] ADDEND = 64'h0000_0100_0000_0011;
  localparam string NAME = "dir_dev_window_host";

  sea_devmem_model devmem;
  sea_home_device device;
  sea_devmem_address_log address_log;
  sea_maint_driver maint;
  logic [LINE_ADDR_W-1:0] lines[PAGES];
  logic [LINE_W-1:0] expected[PAGES];

  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
    devmem = sea_devmem_vifs::model;
    if (devmem == null) begin
      sea_tb_report::error(NAME, "a device memory test runs in a build without device memory");
      devmem = new(sea_devmem_vifs::devmem, env.seed);
    end

    // the home's device memory is the window up to its end, the pages above are its own
    device = env.host.attach_device(DEV_BASE, DEV_END, TABLE_OFFSET);
    address_log = new();
    devmem.observers.push_back(address_log);
    maint = new(env);
    for (int unsigned k = 0; k < PAGES; k++) begin
      lines[k] = (LINE_ADDR_W'(HOST_BASE + PAGE_W'(k + 1)) << 6) + LINE_ADDR_W'(LINE_IN_PAGE);
    end
  endfunction

  virtual function void configure();
    env.window_base = HOST_BASE;
    env.window_limit = HOST_LIMIT;
    env.model.window_base = HOST_BASE;
    env.model.window_limit = HOST_LIMIT;
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
    env.host.home.snoop_race_percent = 0;
  endfunction

  function void expect_okay(sea_axi_item item, string what);
    bit okay;
    okay = item.kind == AXI_READ || item.bresp == 2'(RESP_OKAY);
    foreach (item.rresp[i]) begin
      okay &= item.rresp[i] == 2'(RESP_OKAY);
    end
    if (item.kind != AXI_WRITE && item.rresp.size() == 0) begin
      okay = 1'b0;
    end
    void'(sea_tb_report::check(
        okay, NAME, $sformatf("%s at 0x%0h not answered OKAY", what, item.addr)
    ));
  endfunction

  function void expect_line(sea_axi_item item, logic [LINE_W-1:0] value, string what);
    logic [LINE_W-1:0] seen;
    if (item.rdata.size() != 2) begin
      sea_tb_report::error(NAME, $sformatf("%s returned %0d beats", what, item.rdata.size()));
      return;
    end
    seen = {item.rdata[1], item.rdata[0]};
    void'(sea_tb_report::check(
        seen == value,
        NAME,
        $sformatf(
            "%s at 0x%0h returned 0x%0h, expected 0x%0h", what, item.addr, seen, value)
    ));
  endfunction

  // device requests for a line from a cycle on, those answered Retry left out
  function void link_ops(logic [LINE_ADDR_W-1:0] line, longint since, longint until_cycle,
                         ref d2h_req_op_e ops[$]);
    ops.delete();
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since &&
          env.watch.requests[i].cycle < until_cycle && env.watch.requests[i].answer != HRSP_RETRY) begin
        ops.push_back(env.watch.requests[i].op);
      end
    end
  endfunction

  function string op_names(d2h_req_op_e ops[$]);
    string names;
    names = "";
    foreach (ops[i]) begin
      names = {names, i == 0 ? "" : " ", d2h_req_name(ops[i])};
    end
    return ops.size() == 0 ? "none" : names;
  endfunction

  // the software's steps of the window registers, with the bias table in place first
  task program_windows();
    logic [31:0] low;
    logic [31:0] high;
    devmem.write_word(TABLE_OFFSET, 64'h10);
    device.set_table(DEV_BASE + PAGE_W'(4), 1'b1);
    env.apb.write_ok(REG_BIAS_BASE_LO, 32'(TABLE_OFFSET));
    env.apb.write_ok(REG_BIAS_BASE_HI, 32'(TABLE_OFFSET >> 32));
    env.apb.write_ok(REG_DEV_BASE_LO, 32'(DEV_BASE));
    env.apb.write_ok(REG_DEV_BASE_HI, 32'(DEV_BASE >> 32));
    env.apb.write_ok(REG_DEV_LIMIT_LO, 32'(DEV_LIMIT));
    env.apb.write_ok(REG_DEV_LIMIT_HI, 32'(DEV_LIMIT >> 32));
    env.apb.read_ok(REG_DEV_LIMIT_LO, low);
    env.apb.read_ok(REG_DEV_LIMIT_HI, high);
    void'(sea_tb_report::check(
        {high[3:0], low} == DEV_LIMIT,
        NAME,
        $sformatf(
            "DEV_LIMIT reads 0x%0h, written 0x%0h", {high[3:0], low}, DEV_LIMIT)
    ));
  endtask

  // load, store of the whole line, 64-bit fetch-add, load
  task access (int unsigned k);
    sea_axi_item item;
    logic [LINE_W-1:0] stored;
    logic [63:0] old_value;
    string what;
    what = $sformatf("page 0x%0h", HOST_BASE + PAGE_W'(k + 1));
    env.model.init_line(lines[k]);

    load_line(0, lines[k], item);
    expect_okay(item, {what, " first load"});
    expect_line(item, env.host.home.read_memory(lines[k]), {what, " first load"});

    stored = random_line();
    store_line(0, lines[k], stored, item);
    expect_okay(item, {what, " store"});

    item = env.atomic_item(WOP_FETCH_ADD, {lines[k], 6'(FETCH_ADD_BYTE)}, 1'b1, ADDEND);
    env.run_item(0, item);
    expect_okay(item, {what, " fetch-add"});
    old_value = env.atomic_old(item);
    void'(sea_tb_report::check(
        old_value == stored[FETCH_ADD_BYTE*8+:64],
        NAME,
        $sformatf(
            "%s fetch-add returned 0x%0h, stored 0x%0h",
            what,
            old_value,
            stored[FETCH_ADD_BYTE*8+:64])
    ));
    expected[k] = stored;
    expected[k][FETCH_ADD_BYTE*8+:64] = stored[FETCH_ADD_BYTE*8+:64] + ADDEND;

    load_line(0, lines[k], item);
    expect_okay(item, {what, " second load"});
    expect_line(item, expected[k], {what, " second load"});
  endtask

  virtual task body();
    longint started;
    longint cleaned;
    longint reloaded;
    bit done;
    d2h_req_op_e ops[$];
    sea_axi_item item;

    program_windows();
    maint.start();
    started = longint'(sea_tb_report::cycle);
    for (int unsigned k = 0; k < PAGES; k++) begin
      access (k);
    end

    cleaned = longint'(sea_tb_report::cycle);
    maint.run_range(MAINT_CLEAN_INV, LINE_ADDR_W'(HOST_BASE + PAGE_W'(1)) << 6, PAGES * 64,
                    "clean-invalidate of the four pages", done);
    void'(sea_tb_report::check(done, NAME, "clean-invalidate did not finish"));
    foreach (lines[k]) begin
      void'(sea_tb_report::check(
          env.host.home.read_memory(
              lines[k]
          ) == expected[k],
          NAME,
          $sformatf(
              "home memory of line 0x%0h after the clean-invalidate is 0x%0h, expected 0x%0h",
              lines[k],
              env.host.home.read_memory(
                  lines[k]
              ),
              expected[k])
      ));
    end

    reloaded = longint'(sea_tb_report::cycle);
    foreach (lines[k]) begin
      load_line(0, lines[k], item);
      expect_okay(item, $sformatf("reload of line 0x%0h", lines[k]));
      expect_line(item, expected[k], $sformatf("reload of line 0x%0h", lines[k]));
    end
    env.quiesce();

    // each line: RdShared first and only fetches while it is used, one DirtyEvict for the
    // clean-invalidate, one RdShared for the reload
    foreach (lines[k]) begin
      bit fetches_only;
      link_ops(lines[k], started, cleaned, ops);
      fetches_only = ops.size() != 0 && ops[0] == DREQ_RD_SHARED;
      foreach (ops[i]) begin
        fetches_only &= ops[i] inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE};
      end
      void'(sea_tb_report::check(
          fetches_only,
          NAME,
          $sformatf(
              "line 0x%0h sent %s for its accesses, expected RdShared and then fetches only",
              lines[k],
              op_names(
                  ops
              ))
      ));
      link_ops(lines[k], cleaned, reloaded, ops);
      void'(sea_tb_report::check(
          ops.size() == 1 && ops[0] == DREQ_DIRTY_EVICT,
          NAME,
          $sformatf(
              "line 0x%0h sent %s for the clean-invalidate, expected one DirtyEvict",
              lines[k],
              op_names(
                  ops
              ))
      ));
      link_ops(lines[k], reloaded, longint'(sea_tb_report::cycle) + 1, ops);
      void'(sea_tb_report::check(
          ops.size() == 1 && ops[0] == DREQ_RD_SHARED,
          NAME,
          $sformatf(
              "line 0x%0h sent %s for the reload, expected one RdShared", lines[k], op_names(ops))
      ));
    end

    // no line of these pages, and no bias table word, is read or written in device memory
    foreach (address_log.addresses[i]) begin
      longint unsigned offset;
      offset = longint'(address_log.addresses[i].line) << 6;
      sea_tb_report::error(NAME, $sformatf(
                           "device memory %s at offset 0x%0h (cycle %0d)%s",
                           address_log.addresses[i].kind == DEVMEM_READ_ISSUED ? "read" : "write",
                           offset,
                           address_log.addresses[i].cycle,
                           offset >= TABLE_OFFSET && offset < TABLE_OFFSET + 64'h20_0000 ?
                               ", a bias table line" : ""
                           ));
    end

    env.final_readback(touched);
    devmem.final_report();
    void'(sea_tb_report::check(
        devmem.violations == 0 && device.violations == 0,
        NAME,
        "device memory or bias checks failed"
    ));
  endtask
endclass
