// The worst case of T_host (interface specification, Bounds): HOST_SLOTS HostRds from the second
// agent, each to a different device-bias page whose 64 lines are dirty in the cache, arrive
// one a cycle, so the first starts a host-triggered flip and the others wait for the host
// context behind it and behind one another, and the last runs the eighth flip. The run keeps
// the bound's assumptions: a device memory that is always ready with fixed latencies, no
// software flip, no other engine traffic and no eviction while the flips run, and a home that
// returns credits at once. Every HostRd and HostWr of the run is checked against T_host,
// computed here as the specification states. A second round has the second agent take the
// lines exclusive and write them back, so HostWrs are measured as well; those find the pages
// in host bias and wait for no flip.
class sea_test_dir_host_flip_wait extends sea_test_dbuild_base;
  localparam int unsigned LINES_PER_PAGE = 64;

  longint unsigned flip_bound;
  longint unsigned look_bound;
  longint unsigned host_bound;
  int unsigned concurrent_max;

  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
    initial_bias = '1;
  endfunction

  virtual function void configure();
    sea_home_model home;
    int unsigned read_latency;
    int unsigned write_latency;
    int unsigned writeback_latency;
    int unsigned held_latency;
    home = env.host.home;
    home.fixed_latency = 1'b1;
    env.host.peer.issue_percent = 0;
    devmem.read_latency = LATENCY;
    devmem.write_latency = LATENCY;
    devmem.extra_percent = 0;
    devmem.ready_percent = '{100, 100, 100};

    // T_flip, T_look and T_host as the interface specification (Bounds) gives them; L_wb is
    // the home's answer latency, which is also its WbAck latency
    read_latency = devmem.read_latency;
    write_latency = devmem.write_latency;
    writeback_latency = home.latency;
    held_latency = writeback_latency > write_latency ? writeback_latency : write_latency;
    flip_bound = spec_flip_bound(read_latency, write_latency, held_latency);
    look_bound = longint'(read_latency) + 16 +
        longint'(HOST_REQUEST_SLOTS) * (longint'(sea_tb_cfg::banks) + 3);
    host_bound = flip_bound + HOST_REQUEST_SLOTS * (look_bound + flip_bound) + look_bound +
        longint'(read_latency > write_latency ? read_latency : write_latency) + 8;
    device.host_read_bound = host_bound;
    device.host_write_bound = host_bound;
  endfunction

  function logic [LINE_ADDR_W-1:0] request_line(int unsigned page);
    return device_line(page, (page * 7 + 3) % LINES_PER_PAGE);
  endfunction

  // host requests in the device at once, sampled every cycle while the round runs
  task watch_requests(ref bit running);
    int unsigned count;
    while (running) begin
      count = 0;
      foreach (device.requests[tag]) begin
        if (device.requests[tag].sent && !device.requests[tag].answered) begin
          count++;
        end
      end
      concurrent_max = count > concurrent_max ? count : concurrent_max;
      env.wait_cycles(1);
    end
  endtask

  task peer_wait(int unsigned cycles, string what);
    repeat (cycles) begin
      if (env.host.peer.outstanding() == 0) begin
        return;
      end
      env.wait_cycles(1);
    end
    sea_tb_report::error("dir_host_flip_wait", $sformatf(
                         "%s: %0d second-agent operations outstanding after %0d cycles", what,
                         env.host.peer.outstanding(), cycles));
  endtask

  virtual task body();
    sea_axi_item items[$];
    bit running;
    longint started;
    longint unsigned reads_before;
    longint unsigned writes_before;
    open_device_window();

    // every line of every page dirty under device bias
    for (int unsigned page = 0; page < HOST_REQUEST_SLOTS; page++) begin
      for (int unsigned index = 0; index < LINES_PER_PAGE; index++) begin
        sea_axi_item item;
        logic [LINE_W-1:0] data;
        int unsigned port;
        port = port_of(page * LINES_PER_PAGE + index);
        data = random_line();
        item = new();
        item.kind = AXI_WRITE;
        item.addr = {device_line(page, index), 6'd0};
        item.len = 8'd1;
        item.wdata.push_back(data[255:0]);
        item.wdata.push_back(data[511:256]);
        item.wstrb.push_back('1);
        item.wstrb.push_back('1);
        env.masters[port].post(item);
        items.push_back(item);
        touch(device_line(page, index));
      end
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end
    env.wait_ports_idle();
    env.wait_cycles(200);

    // one HostRd a page, a cycle apart
    reads_before = device.host_reads;
    running = 1'b1;
    concurrent_max = 0;
    fork
      watch_requests(running);
    join_none
    started = longint'(sea_tb_report::cycle);
    for (int unsigned page = 0; page < HOST_REQUEST_SLOTS; page++) begin
      env.host.peer.start(request_line(page), PEER_LOAD);
      env.wait_cycles(1);
    end
    peer_wait(int'(host_bound) + 4000, "HostRd round");
    running = 1'b0;
    env.wait_cycles(2);
    sea_tb_report::info("dir_host_flip_wait", $sformatf(
                        "HostRd round: %0d HostRds, %0d in the device at once at most, worst %0d cycles, T_flip %0d, T_look %0d, T_host %0d",
                        device.host_reads - reads_before, concurrent_max, device.host_read_max,
                        flip_bound, look_bound, host_bound));
    figure("dir_host_flip_wait_read_worst", real'(device.host_read_max), "cycles");
    figure("dir_host_flip_wait_bound", real'(host_bound), "cycles");
    void'(sea_tb_report::check(
        device.host_reads - reads_before >= HOST_REQUEST_SLOTS &&
            concurrent_max >= HOST_REQUEST_SLOTS,
        "dir_host_flip_wait",
        $sformatf(
            "worst case not built: %0d HostRds, %0d in the device at once, %0d wanted",
            device.host_reads - reads_before,
            concurrent_max,
            HOST_REQUEST_SLOTS)
    ));
    for (int unsigned page = 0; page < HOST_REQUEST_SLOTS; page++) begin
      void'(sea_tb_report::check(
          !table_bit(page), "dir_host_flip_wait", $sformatf(
          "page %0d still in device bias after its HostRd", page)));
    end

    // the second agent takes the lines exclusive and writes them back: HostRd, then HostWr
    writes_before = device.host_writes;
    for (int unsigned page = 0; page < HOST_REQUEST_SLOTS; page++) begin
      env.host.peer.start(request_line(page), PEER_STORE);
      env.wait_cycles(1);
    end
    peer_wait(int'(host_bound) + 4000, "store round");
    for (int unsigned page = 0; page < HOST_REQUEST_SLOTS; page++) begin
      env.host.peer.recall(request_line(page), 1'b1);
      env.wait_cycles(1);
    end
    env.quiesce();
    figure("dir_host_flip_wait_write_worst", real'(device.host_write_max), "cycles");
    void'(sea_tb_report::check(
        device.host_writes - writes_before >= HOST_REQUEST_SLOTS,
        "dir_host_flip_wait",
        $sformatf(
            "%0d HostWrs after the second agent's writebacks, %0d wanted",
            device.host_writes - writes_before,
            HOST_REQUEST_SLOTS)
    ));
    void'(sea_tb_report::check(
        device.late_host_requests == 0,
        "dir_host_flip_wait",
        $sformatf(
            "%0d host requests past T_host (%0d cycles)", device.late_host_requests, host_bound)
    ));
    finish();
  endtask
endclass
