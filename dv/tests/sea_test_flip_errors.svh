// Software flips to device bias of host-bias pages whose table reads fail. When every read
// fails the flip ends with ERROR, no table write and the page in host bias; when only the first
// fails the flip ends normally with the page in device bias.
class sea_test_dir_flip_errors extends sea_test_holes_base;
  localparam int unsigned ALL_FAIL_PAGE = 2;
  localparam int unsigned FIRST_FAIL_PAGE = 5;

  function new(sea_tb_env env);
    super.new(env, "dir_flip_errors");
    initial_bias = 8'b0000_0000;
  endfunction

  // engine copies of the first four lines and peer copies of the next four, all under host bias
  task share_page(int unsigned page);
    sea_axi_item item;
    for (int unsigned i = 0; i < 4; i++) begin
      load_line(port_of(i), device_line(page, i), item);
      void'(sea_tb_report::check(
          item.rresp[0] == RESP_OKAY,
          test_name,
          $sformatf(
              "load of line %0d of page %0d before the flip did not get OKAY", i, page)
      ));
    end
    for (int unsigned i = 4; i < 8; i++) begin
      peer_op(device_line(page, i), PEER_STORE);
    end
    env.wait_cycles(50);
  endtask

  // the record names the table line read, with no cache location or syndrome
  task check_table_record(string phase);
    logic [31:0] address_low;
    logic [31:0] address_high;
    logic [31:0] location;
    logic [31:0] syndrome;
    longint unsigned line;
    env.apb.read_ok(REG_ERR_ADDR_LO, address_low);
    env.apb.read_ok(REG_ERR_ADDR_HI, address_high);
    env.apb.read_ok(REG_ERR_LOC, location);
    env.apb.read_ok(REG_ERR_SYNDROME, syndrome);
    line = longint'({address_high[15:0], address_low[31:6]});
    void'(sea_tb_report::check(
        line == longint'(table_line()) && location == '0 && syndrome == '0,
        test_name,
        $sformatf(
            "%s: ERR_ADDR line 0x%0h (table line 0x%0h), ERR_LOC 0x%0h, ERR_SYNDROME 0x%0h",
            phase,
            line,
            table_line(),
            location,
            syndrome)
    ));
  endtask

  // table word, error log, counts and interrupt after a software flip to device bias
  task check_flip(int unsigned page, bit table_fails, logic [31:0] status,
                  int unsigned failed_reads, logic [31:0] ce_before, logic [31:0] ue_before,
                  int unsigned grants_before);
    logic [31:0] ce_after;
    logic [31:0] ue_after;
    logic [31:0] irq;
    string phase;
    phase = $sformatf("page %0d, first read failing", page);
    if (table_fails) begin
      phase = $sformatf("page %0d, all reads failing", page);
    end
    void'(sea_tb_report::check(
        status[1] && status[2] == table_fails,
        test_name,
        $sformatf(
            "%s: FLIP_STATUS 0x%0h", phase, status)
    ));
    void'(sea_tb_report::check(
        table_bit(
            page
        ) == !table_fails,
        test_name,
        $sformatf(
            "%s: table bit %0d", phase, table_bit(page))
    ));
    void'(sea_tb_report::check(
        device.bias_grants == grants_before + 1 && device.acquire_state.size() == 0,
        test_name,
        $sformatf(
            "%s: %0d BiasGrant, %0d acquisitions still open",
            phase,
            device.bias_grants - grants_before,
            device.acquire_state.size())
    ));

    // one uncorrectable event for each failed read, none of them ERR_DECODE
    void'(sea_tb_report::check(
        failed_reads != 0,
        test_name,
        $sformatf(
            "%s: no table read was answered with an error", phase)
    ));
    expect_logged(ERR_BIAS_TABLE, phase);
    check_table_record(phase);
    error_counts(ce_after, ue_after);
    env.apb.read_ok(REG_IRQ_STATUS, irq);
    void'(sea_tb_report::check(
        ue_after - ue_before == failed_reads,
        test_name,
        $sformatf(
            "%s: ERR_UE_COUNT up %0d for %0d failed table reads",
            phase,
            ue_after - ue_before,
            failed_reads)
    ));
    void'(sea_tb_report::check(
        ce_after == ce_before,
        test_name,
        $sformatf(
            "%s: ERR_CE_COUNT up %0d", phase, ce_after - ce_before)
    ));
    void'(sea_tb_report::check(
        irq[1], test_name, $sformatf("%s: IRQ_STATUS 0x%0h without UE", phase, irq)
    ));
  endtask

  // engine misses to lines of the page that the flip flushed: through the home in host bias,
  // straight to device memory in device bias
  task check_engine_misses(int unsigned page, bit device_bias);
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    longint since;
    int unsigned requests;
    since = longint'(sea_tb_report::cycle);
    for (int unsigned i = 0; i < 12; i++) begin
      line = device_line(page, i);
      if (i % 3 == 0) begin
        store_line(port_of(i), line, random_line(), item);
        void'(sea_tb_report::check(
            item.bresp == RESP_OKAY,
            test_name,
            $sformatf(
                "store to line %0d of page %0d after the flip did not get OKAY", i, page)
        ));
      end else begin
        load_line(port_of(i), line, item);
        void'(sea_tb_report::check(
            item.rresp[0] == RESP_OKAY,
            test_name,
            $sformatf(
                "load of line %0d of page %0d after the flip did not get OKAY", i, page)
        ));
      end
      requests += env.watch.count_requests(line, since);
    end
    if (device_bias) begin
      void'(sea_tb_report::check(
          requests == 0,
          test_name,
          $sformatf(
              "%0d link requests for 12 misses to page %0d in device bias", requests, page)
      ));
    end else begin
      void'(sea_tb_report::check(
          requests >= 12,
          test_name,
          $sformatf(
              "%0d link requests for 12 misses to page %0d in host bias", requests, page)
      ));
    end
  endtask

  // the home's HostRd and HostWr to the page after BiasGrantAck
  task check_host_requests(int unsigned page);
    logic [LINE_ADDR_W-1:0] line;
    int unsigned reads_before;
    int unsigned writes_before;
    reads_before = device.host_reads;
    writes_before = device.host_writes;
    line = device_line(page, 20);
    peer_op(line, PEER_STORE);
    env.host.peer.recall(line, 1'b1);
    peer_wait();
    peer_op(device_line(page, 21), PEER_LOAD);
    env.wait_cycles(200);
    void'(sea_tb_report::check(
        device.host_reads > reads_before && device.host_writes > writes_before &&
            device.requests.size() == 0,
        test_name,
        $sformatf(
            "page %0d after the flip: %0d HostRd and %0d HostWr served, %0d open",
            page,
            device.host_reads - reads_before,
            device.host_writes - writes_before,
            device.requests.size())
    ));
  endtask

  // one software flip to device bias with the table line failing count reads (0 for all)
  task failing_flip(int unsigned page, int unsigned count, output logic [31:0] status,
                    output int unsigned failed_reads, output logic [31:0] ce_before,
                    output logic [31:0] ue_before, output int unsigned grants_before);
    int unsigned errors_before;
    longint started;
    clear_error_log();
    error_counts(ce_before, ue_before);
    grants_before = device.bias_grants;
    errors_before = devmem.error_responses;
    fail_table_reads(count);
    flip(page, 1'b1, started);
    flip_status(status);
    devmem.clear_injections();
    env.wait_cycles(100);
    failed_reads = devmem.error_responses - errors_before;
  endtask

  virtual task body();
    logic [31:0] status;
    logic [31:0] ce_before;
    logic [31:0] ue_before;
    int unsigned failed_reads;
    int unsigned grants_before;
    open_device_window();

    // every table read fails: no table write, the page stays in host bias and the home's
    // acquisition still ends
    share_page(ALL_FAIL_PAGE);
    device.table_error_pages[DEV_BASE+ALL_FAIL_PAGE] = 1'b1;
    failing_flip(ALL_FAIL_PAGE, 0, status, failed_reads, ce_before, ue_before, grants_before);
    check_flip(ALL_FAIL_PAGE, 1'b1, status, failed_reads, ce_before, ue_before, grants_before);
    check_engine_misses(ALL_FAIL_PAGE, 1'b0);
    check_host_requests(ALL_FAIL_PAGE);
    device.table_error_pages.delete(DEV_BASE + ALL_FAIL_PAGE);

    // the first table read fails and the update's read succeeds: the flip writes the table
    share_page(FIRST_FAIL_PAGE);
    failing_flip(FIRST_FAIL_PAGE, 1, status, failed_reads, ce_before, ue_before, grants_before);
    check_flip(FIRST_FAIL_PAGE, 1'b0, status, failed_reads, ce_before, ue_before, grants_before);
    check_engine_misses(FIRST_FAIL_PAGE, 1'b1);
    check_host_requests(FIRST_FAIL_PAGE);
    clear_error_log();
    finish();
  endtask
endclass
