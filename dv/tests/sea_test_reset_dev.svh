// a device memory line whose value after a reset is not yet in device memory
class sea_reset_dev_source extends sea_mem_source;
  sea_mem_source base;
  logic [LINE_W-1:0] pending[logic [LINE_ADDR_W-1:0]];

  function new(sea_mem_source base);
    this.base = base;
  endfunction

  virtual function logic [LINE_W-1:0] initial_line(logic [LINE_ADDR_W-1:0] line);
    if (pending.exists(line)) begin
      return pending[line];
    end
    return base.initial_line(line);
  endfunction
endclass

// The device memory master's rules around a reset. While rst_n is low BREADY and RREADY stay
// low. After it the master issues transfers only for work that arrived after the reset. No
// work can arrive before LinkResetAck when software sends no flip command meanwhile, so the
// master stays quiet until then. The bias cache is empty, so a table read comes before any
// other read. A line write needs the line's own master read, link request or HostWr since the
// reset, and a table write a flip command or a host request.
class sea_reset_dev_master_check;
  virtual sea_devmem_tb_if vif;
  virtual sea_link_tb_if link;
  sea_home_device device;
  bit since_reset[logic [LINE_ADDR_W-1:0]];
  bit flip_since_reset;
  bit table_read;
  bit link_up = 1'b1;
  int unsigned low_samples;
  int unsigned violations;
  int unsigned writes_checked;
  int unsigned table_writes;

  function new(virtual sea_devmem_tb_if vif, virtual sea_link_tb_if link, sea_home_device device);
    this.vif = vif;
    this.link = link;
    this.device = device;
  endfunction

  function void violation(string message);
    violations++;
    sea_tb_report::error("reset_dev", message);
  endfunction

  function void note_flip();
    flip_since_reset = 1'b1;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      observe();
    end
  endtask

  function void observe();
    logic [LINE_ADDR_W-1:0] line;
    // the check starts one clock edge into the reset
    if (vif.rst_n !== 1'b1) begin
      low_samples++;
      since_reset.delete();
      flip_since_reset = 1'b0;
      table_read = 1'b0;
      link_up = 1'b0;
      if (low_samples > 1 && (vif.bready !== 1'b0 || vif.rready !== 1'b0)) begin
        violation($sformatf("m_axi_bready %b and m_axi_rready %b in reset", vif.bready, vif.rready
                  ));
      end
      return;
    end
    low_samples = 0;
    if (!link_up && (vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0 || vif.arvalid !== 1'b0)) begin
      violation($sformatf(
                "master valid before LinkResetAck: awvalid %b wvalid %b arvalid %b",
                vif.awvalid,
                vif.wvalid,
                vif.arvalid
                ));
    end
    if (link.h2d_rsp_valid === 1'b1 && link.h2d_rsp_opcode == 4'(HRSP_LINK_RESET_ACK)) begin
      link_up = 1'b1;
    end

    // work that arrived since the reset
    if (link.d2h_req_valid === 1'b1 && link.d2h_req_opcode != 4'(DREQ_LINK_RESET)) begin
      since_reset[link.d2h_req_line] = 1'b1;
    end
    if (link.h2d_req_valid === 1'b1) begin
      since_reset[link.h2d_req_line] = 1'b1;
      flip_since_reset = 1'b1;
    end
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      if (device.table_line(longint'(vif.araddr))) begin
        table_read = 1'b1;
      end else begin
        line = device.line_of_offset(longint'(vif.araddr));
        since_reset[line] = 1'b1;
        if (!table_read) begin
          violation($sformatf("read of line 0x%0h before any bias table read since the reset", line
                    ));
        end
      end
    end

    // a write for a line or a flip from before the reset
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      if (device.table_line(longint'(vif.awaddr))) begin
        table_writes++;
        if (!flip_since_reset) begin
          violation($sformatf(
                    "table write at offset 0x%0h with no flip command or host request since the reset",
                    vif.awaddr
                    ));
        end
      end else begin
        line = device.line_of_offset(longint'(vif.awaddr));
        writes_checked++;
        if (!since_reset.exists(line)) begin
          violation($sformatf(
                    "write of line 0x%0h, which the device has not read, requested or been written since the reset",
                    line
                    ));
        end
      end
    end
  endfunction
endclass

// Random engine and second-agent traffic over host lines and device memory lines of both biases,
// software flips in both directions and host-triggered flips, with resets at random points,
// during a software flip, with master reads and writes out, and with host requests out. Every
// reset is followed by an access on every port for the first cycle of link up.
class sea_test_rnd_reset_dev extends sea_test_rnd_bias;
  int unsigned resets = 6;
  // pages 0 to 3 take engine and second-agent traffic, page 4 engine traffic only
  localparam int unsigned FLIP_PAGES = 5;
  localparam int unsigned ENGINE_PAGE = 4;
  localparam int unsigned LOADS_WANTED = 300;
  sea_reset_dev_source reset_source;
  sea_reset_dev_master_check master_check;
  bit stop;
  bit flip_running;
  longint flip_started;
  int unsigned flip_page;
  bit flip_to_device;
  longint last_flip;

  // reset circumstances met
  int unsigned resets_in_flip;
  int unsigned resets_with_master;
  int unsigned resets_with_host;
  int unsigned doubled;
  int unsigned flips_to_device;
  int unsigned flips_to_host;
  // software flips that ended with the table changed to the bias they asked for
  int unsigned changed_to_device;
  int unsigned changed_to_host;
  bit flip_from_device;
  int unsigned lines_kept;
  int unsigned lines_pending;

  function new(sea_tb_env env);
    super.new(env);
    budget = 600000;
    initial_bias = 8'b0001_0101;
    reset_source = new(dbuild_source);
    env.model.source = reset_source;
    master_check = new(sea_devmem_vifs::devmem, env.link, device);
  endfunction

  virtual function void configure();
    super.configure();
    env.ctrl.check_reset_outputs = 1'b1;
    env.host.peer.issue_percent  = 10;
  endfunction

  task traffic_loop(int unsigned port);
    while (!stop) begin
      env.masters[port].post(traffic.make_random());
    end
  endtask

  task start_traffic();
    stop = 1'b0;
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        traffic_loop(port);
      join_none
    end
  endtask

  // start a software flip of a pool page once the last one is done, or note its end
  task flip_step(bit force_start = 1'b0);
    logic [31:0] status;
    longint started;
    longint gap;
    int unsigned page;
    int unsigned first;
    int unsigned candidate;
    bit want_device;
    bit to_device;
    if (flip_running) begin
      env.apb.read_ok(REG_FLIP_STATUS, status);
      if (status[1]) begin
        void'(sea_tb_report::check(
            !status[2], "rnd_reset_dev", $sformatf("flip ended with FLIP_STATUS 0x%0h", status)
        ));
        env.apb.write_ok(REG_FLIP_STATUS, 32'h6);
        flip_running = 1'b0;
        flips++;
        last_flip = longint'(sea_tb_report::cycle);
        if (table_bit(flip_page) == flip_to_device && flip_from_device != flip_to_device) begin
          if (flip_to_device) begin
            changed_to_device++;
          end else begin
            changed_to_host++;
          end
        end
      end else if (longint'(sea_tb_report::cycle) - flip_started > 20000) begin
        sea_tb_report::error("rnd_reset_dev", $sformatf(
                             "software flip did not finish: page %0d to %s bias, started at cycle %0d",
                             flip_page,
                             flip_to_device ? "device" : "host",
                             flip_started
                             ));
        flip_running = 1'b0;
      end
      return;
    end
    gap = longint'($urandom_range(500, 200));
    if (!force_start && longint'(sea_tb_report::cycle) - last_flip < gap) begin
      return;
    end

    // host requests flip the pool's pages to host bias often, so software flips take turns in
    // direction where a page allows it; the second agent never touches the last page, so it
    // leaves host bias only by a software flip and offers one to host bias after every one
    // that took it to device bias
    want_device = flips_to_device <= flips_to_host;
    first = $urandom_range(FLIP_PAGES - 1);
    page = first;
    for (int unsigned tries = 0; tries < 2 * FLIP_PAGES; tries++) begin
      candidate = (first + tries) % FLIP_PAGES;
      if (!host_busy(candidate) &&
          (tries >= FLIP_PAGES || table_bit(candidate) != want_device)) begin
        page = candidate;
        break;
      end
    end
    to_device = !table_bit(page);
    flip_page = page;
    flip_to_device = to_device;
    flip_from_device = table_bit(page);
    master_check.note_flip();
    flip(page, to_device, started);
    flip_started = started;
    flip_running = 1'b1;
    if (to_device) begin
      flips_to_device++;
    end else begin
      flips_to_host++;
    end
  endtask

  task run_for(int unsigned cycles);
    longint end_cycle;
    end_cycle = longint'(sea_tb_report::cycle) + longint'(cycles);
    while (longint'(sea_tb_report::cycle) < end_cycle) begin
      flip_step();
      env.wait_cycles(8);
    end
  endtask

  function bit host_request_out();
    foreach (device.requests[tag]) begin
      if (device.requests[tag].sent && !device.requests[tag].answered) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit master_busy();
    return devmem.reads.size() != 0 && devmem.writes.size() + devmem.aw_waiting.size() != 0;
  endfunction

  // the circumstance a reset waits for, at most a few thousand cycles
  task reach(int unsigned mode);
    case (mode)
      1: begin
        flip_step();
        if (!flip_running) begin
          flip_step(1'b1);
        end
        env.wait_cycles($urandom_range(120));
      end
      2: begin
        for (int unsigned i = 0; i < 4000 && !master_busy(); i++) begin
          if (i % 8 == 0) begin
            flip_step();
          end
          env.wait_cycles(1);
        end
      end
      3: begin
        for (int unsigned i = 0; i < 4000 && !host_request_out(); i++) begin
          if (i % 8 == 0) begin
            flip_step();
          end
          env.wait_cycles(1);
        end
      end
      default: ;
    endcase
  endtask

  // the value each touched device memory line has after the reset: the second agent's own
  // modified copy, the data of a HostWr that the home sends again after link up, or device
  // memory
  function void restart_device_lines(bit peer_owned[logic [LINE_ADDR_W-1:0]],
                                     logic [LINE_W-1:0] pending[logic [LINE_ADDR_W-1:0]]);
    foreach (touched[i]) begin
      if (!device.owns(touched[i]) || peer_owned.exists(touched[i])) begin
        continue;
      end
      if (pending.exists(touched[i])) begin
        reset_source.pending[touched[i]] = pending[touched[i]];
      end
      env.model.restart_line(touched[i]);
      reset_source.pending.delete(touched[i]);
    end
  endfunction

  // HostWr data that the home holds for device memory, applied in the order it sends it again
  function void pending_writes(ref logic [LINE_W-1:0] pending[logic [LINE_ADDR_W-1:0]]);
    home_host_request_t queued[$];
    int unsigned tags[$];
    device.replay_order(tags);
    foreach (tags[i]) begin
      queued.push_back(device.requests[tags[i]]);
    end
    foreach (device.backlog[i]) begin
      queued.push_back(device.backlog[i]);
    end
    foreach (queued[i]) begin
      logic [LINE_W-1:0] value;
      if (queued[i].op != HREQ_WR) begin
        continue;
      end
      if (pending.exists(queued[i].line)) begin
        value = pending[queued[i].line];
      end else begin
        value = devmem.read_line(devmem_line_t'(device.offset_of(queued[i].line) >> 6));
      end
      for (int unsigned b = 0; b < LINE_BYTES; b++) begin
        if (queued[i].mask[b]) begin
          value[b*8+:8] = queued[i].data[b*8+:8];
        end
      end
      pending[queued[i].line] = value;
    end
  endfunction

  function sea_axi_item first_access(int unsigned round, int unsigned port);
    logic [LINE_ADDR_W-1:0] line;
    int unsigned kind;
    int unsigned wanted;

    // kind 0 a host line, 1 a host-bias line, 2 a device-bias line
    kind = (round + port) % 3;
    for (int unsigned tries = 0; tries < 64; tries++) begin
      line = traffic.pick_line();
      if (!device.owns(line)) begin
        wanted = 0;
      end else begin
        wanted = table_bit(int'(device.page_of(line) - line_t'(DEV_BASE))) ? 2 : 1;
      end
      if (wanted == kind) begin
        break;
      end
    end
    case ((round + 2 * port + round / 3) % 3)
      0: return env.load_item({line, 6'd0}, 2);
      1: return env.store_item({line, 6'd32}, random_beat(), $urandom | 32'h1);
      default: return env.atomic_item(WOP_FETCH_ADD, {line, 6'd8}, 1'b1, 64'(port + 1));
    endcase
  endfunction

  task check_first(sea_axi_item first[$], int unsigned round, longint reset_cycle);
    void'(sea_tb_report::check(
        env.watch.link_reset_ack_cycle > reset_cycle,
        "rnd_reset_dev",
        $sformatf(
            "reset %0d: no LinkResetAck after the reset", round)
    ));
    foreach (first[i]) begin
      void'(sea_tb_report::check(
          !first[i].aborted && first[i].issue_cycle > env.watch.link_reset_ack_cycle &&
                               first[i].issue_cycle <= env.watch.link_reset_ack_cycle + 2,
          "rnd_reset_dev",
          $sformatf(
              "reset %0d port %0d: first access to 0x%0h accepted at cycle %0d, LinkResetAck at %0d",
              round,
              i,
              first[i].addr,
              first[i].issue_cycle,
              env.watch.link_reset_ack_cycle)
      ));
    end
  endtask

  // one reset, or two with the second during the sweep or the link reset
  task reset_round(int unsigned round, int unsigned mode);
    sea_axi_item first[$];
    sea_axi_item item;
    bit peer_owned[logic [LINE_ADDR_W-1:0]];
    logic [LINE_W-1:0] pending[logic [LINE_ADDR_W-1:0]];
    logic [31:0] status;
    longint reset_cycle;
    int unsigned link_resets;
    int unsigned length;
    bit in_flip;
    bit with_master;
    bit with_host;

    // what is out at the reset
    in_flip = 1'b0;
    if (flip_running) begin
      env.apb.read_ok(REG_FLIP_STATUS, status);
      in_flip = status[0];
    end
    with_master = master_busy();
    with_host   = host_request_out();
    resets_in_flip += in_flip;
    resets_with_master += with_master;
    resets_with_host += with_host;
    length = 1 + $urandom % 20;
    sea_tb_report::info("rnd_reset_dev", $sformatf(
                        "reset %0d (mode %0d) of %0d cycles: flip %0d, %0d reads and %0d writes on the master, %0d host requests, %0d device requests",
                        round,
                        mode,
                        length,
                        in_flip,
                        devmem.reads.size(),
                        devmem.writes.size() + devmem.aw_waiting.size(),
                        device.requests.size(),
                        env.host.home.open_tags.size()
                        ));
    stop = 1'b1;
    reset_cycle = longint'(sea_tb_report::cycle);
    env.hold_reset(length);
    if (round % 2 == 1) begin
      int unsigned gap;
      gap = $urandom % (sea_tb_cfg::sets() + 8);
      length = 1 + $urandom % 8;
      env.wait_cycles(gap);
      sea_tb_report::info("rnd_reset_dev", $sformatf(
                          "second reset of %0d cycles, %0d cycles after the first", length, gap));
      env.hold_reset(length);
      doubled++;
    end
    flip_running = 1'b0;
    link_resets  = env.host.home.link_resets;

    // The home keeps serving the second agent from its own copy while the device is in reset,
    // so the agent's modified lines and the home's HostWr data are read here, after the reset,
    // and not when it began. Device memory takes no write until the link is up again.
    foreach (touched[i]) begin
      if (device.owns(touched[i]) && env.host.peer.state_of(touched[i]) == MESI_M) begin
        peer_owned[touched[i]] = 1'b1;
      end
    end
    pending_writes(pending);
    lines_kept += peer_owned.size();
    lines_pending += pending.size();

    // the cache and a running flip are lost; device memory and the table stay
    restart_device_lines(peer_owned, pending);
    device.direct.delete();
    for (int unsigned p = 0; p < DEV_PAGES; p++) begin
      device.set_table(line_t'(DEV_BASE) + line_t'(p), table_bit(p));
    end

    // an access on every port for the first cycle of link up, then the windows
    for (int unsigned p = 0; p < env.ports; p++) begin
      item = first_access(round, p);
      env.masters[p].post(item);
      first.push_back(item);
    end
    env.apb.set_host_window(env.window_base, env.window_limit);
    env.apb.read_ok(REG_FLIP_STATUS, status);
    void'(sea_tb_report::check(
        status == 0, "rnd_reset_dev", $sformatf("FLIP_STATUS 0x%0h after the reset", status)
    ));
    env.apb.write_ok(REG_BIAS_BASE_LO, 32'(TABLE_OFFSET));
    env.apb.write_ok(REG_BIAS_BASE_HI, 32'(TABLE_OFFSET >> 32));
    env.apb.write_ok(REG_DEV_BASE_LO, 32'(DEV_BASE));
    env.apb.write_ok(REG_DEV_BASE_HI, 32'(DEV_BASE >> 32));
    env.apb.write_ok(REG_DEV_LIMIT_LO, 32'(DEV_BASE + DEV_PAGES));
    env.apb.write_ok(REG_DEV_LIMIT_HI, 32'((DEV_BASE + DEV_PAGES) >> 32));

    // the home records device-owned lines as poisoned on LinkReset; device memory lines are
    // not, because device memory keeps their value
    repeat (env.link_up_timeout) begin
      if (env.host.home.link_resets != link_resets) begin
        break;
      end
      env.wait_cycles(1);
    end
    foreach (touched[i]) begin
      devmem_line_t offset_line;
      if (!device.owns(touched[i]) || peer_owned.exists(touched[i])) begin
        continue;
      end
      offset_line = devmem_line_t'(device.offset_of(touched[i]) >> 6);
      if (!devmem.line_poisoned(offset_line)) begin
        env.model.line_poisoned.delete(touched[i]);
      end
    end
    foreach (first[i]) begin
      first[i].wait_done();
    end
    check_first(first, round, reset_cycle);
  endtask

  virtual task body();
    int unsigned modes[$];
    logic [LINE_ADDR_W-1:0] peer_lines[$];
    open_device_window();
    fork
      master_check.run();
    join_none
    traffic = new(env);
    for (int unsigned page = 0; page < 4; page++) begin
      for (int unsigned i = 0; i < 5; i++) begin
        traffic.lines.push_back(device_line(page, i * 13 % 64));
      end
    end
    for (int unsigned i = 0; i < 4; i++) begin
      traffic.lines.push_back(env.contiguous_line(i));
    end
    // host lines in the set of a device-bias line, so its dirty copy is evicted to the master
    for (int unsigned i = 0; i < sea_tb_cfg::ways + 1; i++) begin
      traffic.lines.push_back(host_conflict(device_line(0, 0), i));
    end
    peer_lines = traffic.lines;
    for (int unsigned i = 0; i < 5; i++) begin
      traffic.lines.push_back(device_line(ENGINE_PAGE, i * 13 % 64));
    end
    foreach (traffic.lines[i]) begin
      env.model.init_line(traffic.lines[i]);
      touch(traffic.lines[i]);
    end
    env.host.peer.set_pool(peer_lines);

    // every circumstance at least once, in random order
    for (int unsigned round = 0; round < resets; round++) begin
      modes.push_back(round % 4);
    end
    modes.shuffle();
    for (int unsigned round = 0; round < resets; round++) begin
      start_traffic();
      run_for(300 + $urandom % 1500);
      reach(modes[round]);
      reset_round(round, modes[round]);
    end
    // resets abandon the loads in flight, so traffic goes on until the checked loads make a run
    start_traffic();
    run_for(1500);
    for (int unsigned step = 0; step < 8 && env.model.loads_checked <= LOADS_WANTED; step++) begin
      run_for(500);
    end
    stop = 1'b1;
    while (flip_running) begin
      flip_step();
      env.wait_cycles(8);
    end
    finish();
    figure("rnd_reset_dev_link_resets", real'(env.host.home.link_resets), "link resets");
    void'(sea_tb_report::check(
        env.host.home.link_resets >= resets + 1 &&
            env.host.home.link_resets <= resets + 1 + doubled,
        "rnd_reset_dev",
        $sformatf(
            "%0d link resets after bring-up and %0d resets, %0d of them doubled",
            env.host.home.link_resets,
            resets,
            doubled)
    ));
    void'(sea_tb_report::check(
        master_check.violations == 0 && master_check.writes_checked > 0,
        "rnd_reset_dev",
        $sformatf(
            "master after reset: %0d violations, %0d line writes checked",
            master_check.violations,
            master_check.writes_checked)
    ));
    sea_tb_report::info("rnd_reset_dev", $sformatf(
                        "resets: %0d in a flip, %0d with master reads and writes out, %0d with host requests out, %0d doubled; software flips %0d to device (%0d changed the table), %0d to host (%0d changed the table); %0d lines kept by the second agent, %0d with HostWr data pending",
                        resets_in_flip,
                        resets_with_master,
                        resets_with_host,
                        doubled,
                        flips_to_device,
                        changed_to_device,
                        flips_to_host,
                        changed_to_host,
                        lines_kept,
                        lines_pending
                        ));
    void'(sea_tb_report::check(
        resets_in_flip > 0 && resets_with_master > 0 && resets_with_host > 0 &&
                               changed_to_device > 0 && changed_to_host > 0 &&
                               device.host_reads > 0 && device.host_writes > 0 &&
                               env.model.loads_checked > 200,
        "rnd_reset_dev",
        $sformatf(
            "thin run: resets in a flip %0d, with the master busy %0d, with host requests %0d, software flips that changed the table %0d to device and %0d to host, %0d HostRd, %0d HostWr, %0d loads checked",
            resets_in_flip,
            resets_with_master,
            resets_with_host,
            changed_to_device,
            changed_to_host,
            device.host_reads,
            device.host_writes,
            env.model.loads_checked)
    ));
  endtask
endclass
