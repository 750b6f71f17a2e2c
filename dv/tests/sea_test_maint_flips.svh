// A clean-invalidate range over device-bias pages 6 and 7, 16 of their lines dirty, while flips
// run back to back on pages 0 to 5. HostRds of the second agent flip device-bias pages to host
// bias, two waiting in the device at a time, and software flips return them to device bias. Every
// port loads and stores host memory lines, and the home keeps SnpInv to absent lines coming, so
// that each line operation waits its full arbitration share and one flip context flushes while
// the other finishes. Every range must set MAINT_STATUS.DONE within T_range_flip, every software
// flip must end within T_flip for two flips at once, and every HostRd within T_host.
class sea_test_dir_maint_flips extends sea_test_dmaint_base;
  localparam int unsigned FLIP_PAGES = 6;
  localparam int unsigned RANGE_PAGE = 6;
  localparam int unsigned RANGE_LINES = 128;
  localparam int unsigned HOST_READS = 2;
  localparam int unsigned DIRTY_LINES = 16;
  localparam int unsigned ENGINE_LINES = 32;
  localparam int unsigned SNOOP_LINES = 64;
  localparam int unsigned MIN_FLIPS = 8;
  localparam int unsigned MAX_COMMANDS = 8;
  // T_line of the interface specification (Maintenance)
  localparam int unsigned T_LINE = 24;
  localparam int unsigned MEMORY_LATENCY = 8;
  localparam int unsigned WARM_UP = 3000;
  // the software context starts during the first host flip, so that one context flushes while
  // the other updates the table
  localparam int unsigned STAGGER = 100;

  typedef enum int {
    PAGE_HOST,
    PAGE_DEVICE,
    PAGE_BUSY
  } page_state_e;

  sea_maint_driver maint;
  page_state_e page_state[FLIP_PAGES];
  bit running;
  int unsigned threads;
  int unsigned software_flips;
  int unsigned host_flips;
  int unsigned flips_in_range;
  int unsigned late_flips;
  longint unsigned worst_flip;
  longint unsigned worst_flip_bound;
  int unsigned engine_requests;
  int unsigned snoops_sent;

  function new(sea_tb_env env);
    super.new(env);
    budget = 2000000;
    initial_bias = 8'b1100_0111;
    maint = new(env);
    maint.outcome.device = device;
    maint.outcome.devmem = devmem;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
    env.host.home.snoop_race_percent = 0;
    env.host.home.fixed_latency = 1'b0;
    env.host.home.delay_min = '{4, 1, 4, 1};
    env.host.home.delay_max = '{16, 1, 16, 1};
    devmem.read_latency = MEMORY_LATENCY;
    devmem.write_latency = MEMORY_LATENCY;
    host_bounds();
  endfunction

  static function longint unsigned ceil_div(longint unsigned a, longint unsigned b);
    return (a + b - 1) / b;
  endfunction

  // T_flip of a flip with a second one beside it, for this run's memory and home
  function longint unsigned flip_limit();
    int unsigned held;
    held = env.host.home.delay_max[H2D_RSP] + 16;
    held = held > MEMORY_LATENCY ? held : MEMORY_LATENCY;
    return spec_flip_bound(MEMORY_LATENCY, MEMORY_LATENCY, held, 1'b1);
  endfunction

  // T_host for HostRd, with the flip of the request's own page behind a software flip
  function void host_bounds();
    longint unsigned flip_bound;
    longint unsigned look_bound;
    flip_bound = flip_limit();
    look_bound = spec_look_bound(MEMORY_LATENCY);
    device.host_read_bound = spec_host_bound(flip_bound, look_bound) + look_bound + MEMORY_LATENCY +
        8;
  endfunction

  // the home's longest request to last grant beat in the run, or the memory's write, whichever
  // is longer
  function longint unsigned latency_seen();
    longint unsigned longest;
    longest = MEMORY_LATENCY + 8;
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].answered >= 0 &&
          env.watch.requests[i].answered - env.watch.requests[i].cycle > longest) begin
        longest = env.watch.requests[i].answered - env.watch.requests[i].cycle;
      end
    end
    return longest + longint'(env.host.home.delay_max[H2D_DATA]);
  endfunction

  // T_range while flips run back to back: every line of a bank can wait behind FLIP_RUN flip
  // operations
  function longint unsigned range_limit(longint unsigned latency);
    longint unsigned waits;
    waits = sea_tb_cfg::mshrs / sea_tb_cfg::banks + 8;
    return (FLIP_RUN + 1) * T_LINE * ceil_div(
        RANGE_LINES, sea_tb_cfg::banks
    ) + (DIRTY_LINES + 1) * waits * (latency + 12) + latency;
  endfunction

  function int pick(page_state_e state);
    for (int unsigned i = 0; i < FLIP_PAGES; i++) begin
      if (page_state[i] == state) begin
        return i;
      end
    end
    return -1;
  endfunction

  // software flips to device bias, timed from FLIP_CMD to the poll that shows DONE; the bound
  // adds the home's BiasAcquire to BiasGrant time
  task software_flipper();
    longint started;
    longint poll;
    longint unsigned took;
    longint unsigned limit;
    logic [31:0] status;
    int page;
    while (running) begin
      page = pick(PAGE_HOST);
      if (page < 0) begin
        env.wait_cycles(1);
        continue;
      end
      page_state[page] = PAGE_BUSY;
      flip(page, 1'b1, started);
      took = 0;
      repeat (20000) begin
        poll = longint'(sea_tb_report::cycle);
        env.apb.read_ok(REG_FLIP_STATUS, status);
        if (status[1]) begin
          took = longint'(poll - started);
          env.apb.write_ok(REG_FLIP_STATUS, 32'h6);
          break;
        end
      end
      limit = flip_limit() + device.acquire_last;
      if (took > worst_flip) begin
        worst_flip = took;
        worst_flip_bound = limit;
      end
      if (took == 0 || took > limit || status[2]) begin
        late_flips++;
        sea_tb_report::error("dir_maint_flips", $sformatf(
                             "flip of page %0d to device bias took %0d cycles (0 is none), bound %0d, FLIP_STATUS 0x%0h",
                             page,
                             took,
                             limit,
                             status
                             ));
      end
      software_flips++;
      if (maint.running) begin
        flips_in_range++;
      end
      page_state[page] = PAGE_DEVICE;
    end
    threads--;
  endtask

  // HostRds of the second agent to device-bias pages, each on a line it does not hold. Two wait
  // in the device at a time, so the host flip context starts its next flip as one ends
  task host_flipper();
    logic [LINE_ADDR_W-1:0] lines[int];
    logic [LINE_ADDR_W-1:0] line;
    int finished[$];
    int unsigned round;
    int page;
    while (running || lines.size() != 0) begin
      finished.delete();
      foreach (lines[busy]) begin
        if (!env.host.peer.waiting.exists(lines[busy])) begin
          finished.push_back(busy);
        end
      end
      foreach (finished[i]) begin
        host_flips++;
        if (maint.running) begin
          flips_in_range++;
        end
        page_state[finished[i]] = PAGE_HOST;
        lines.delete(finished[i]);
      end
      page = pick(PAGE_DEVICE);
      line = device_line(page < 0 ? 0 : page, round % 64);
      round++;
      if (running && page >= 0 && lines.size() < HOST_READS && env.host.peer.state_of(
              line
          ) == MESI_I) begin
        page_state[page] = PAGE_BUSY;
        lines[page] = line;
        env.host.peer.start(line, PEER_LOAD);
      end else begin
        env.wait_cycles(1);
      end
    end
    threads--;
  endtask

  // SnpInv to host memory lines the cache does not hold, as many as the snoop credits allow, so
  // that snoops take three of every four arbitration slots and each line operation waits its
  // full share
  task snoop_flood();
    int unsigned index;
    int unsigned number;
    while (running) begin
      number = SNOOP_LINES + index % SNOOP_LINES;
      if (env.host.home.push_stray_snoop(
              fresh_line(number / sea_tb_cfg::banks, number % sea_tb_cfg::banks), SNP_INV
          )) begin
        index++;
        snoops_sent++;
      end else begin
        env.wait_cycles(1);
      end
    end
    threads--;
  endtask

  // loads and stores to host memory lines that stay in the cache, up to eight in flight a port
  task engine(int unsigned port);
    sea_axi_item items[$];
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    while (running) begin
      line = env.contiguous_line($urandom_range(ENGINE_LINES - 1));
      item = $urandom_range(2) == 0 ? env.store_item({line, 6'd0}, random_beat()) :
          env.load_item({line, 6'd0}, 2);
      env.masters[port].post(item);
      items.push_back(item);
      engine_requests++;
      if (items.size() == 8) begin
        items[0].wait_done();
        void'(items.pop_front());
      end
    end
    foreach (items[i]) begin
      items[i].wait_done();
    end
    threads--;
  endtask

  // dirty lines of the range, so that its clean-invalidate writes them to device memory
  task dirty_range();
    sea_axi_item item;
    for (int unsigned i = 0; i < DIRTY_LINES; i++) begin
      store_line(port_of(i), device_line(RANGE_PAGE, i * 13 % RANGE_LINES), random_line(), item);
    end
  endtask

  virtual task body();
    longint unsigned range_time;
    longint unsigned limit;
    longint unsigned latency;
    int unsigned commands;
    bit done;
    open_device_window();
    maint.start();
    for (int unsigned page = 0; page < FLIP_PAGES; page++) begin
      page_state[page] = initial_bias[page] ? PAGE_DEVICE : PAGE_HOST;
    end
    for (int unsigned i = 0; i < ENGINE_LINES; i++) begin
      env.model.init_line(env.contiguous_line(i));
      touch(env.contiguous_line(i));
    end
    for (int unsigned i = 0; i < RANGE_LINES; i++) begin
      touch(device_line(RANGE_PAGE, i));
    end
    dirty_range();

    running = 1'b1;
    threads = 3 + env.ports;
    fork
      snoop_flood();
      host_flipper();
      begin
        env.wait_cycles(STAGGER);
        software_flipper();
      end
    join_none
    for (int unsigned p = 0; p < env.ports; p++) begin
      fork
        automatic int unsigned port = p;
        engine(port);
      join_none
    end
    env.wait_cycles(WARM_UP);

    // the range under the flips, again until enough flips have run beside it, since with more
    // banks one command ends within a few flips. the limit uses the home's latency up to now,
    // and the check below its latency over the whole run
    range_time = 0;
    done = 1'b1;
    while (done && commands < MAX_COMMANDS && (commands == 0 || flips_in_range < MIN_FLIPS)) begin
      if (commands != 0) begin
        dirty_range();
      end
      limit = range_limit(latency_seen());
      maint.program_range(device_line(RANGE_PAGE, 0), RANGE_LINES);
      maint.start_checked(MAINT_CLEAN_INV, 1'b0, "range under back-to-back flips");
      maint.wait_done("range under back-to-back flips", 2 * limit, done);
      if (longint'(maint.done_cycle - maint.go_cycle) > range_time) begin
        range_time = longint'(maint.done_cycle - maint.go_cycle);
      end
      commands++;
    end
    running = 1'b0;
    while (threads != 0) begin
      env.wait_cycles(1);
    end

    // on a bank that never lets maintenance past a flip the range ends only now
    if (!done) begin
      maint.wait_done("range after the flips stopped", 100000, done);
      range_time = longint'(maint.done_cycle - maint.go_cycle);
    end
    latency = latency_seen();
    limit   = range_limit(latency);
    figure("longest range under back-to-back flips", real'(range_time), "cycles");
    figure("range commands", real'(commands), "commands");
    figure("range bound", real'(limit), "cycles");
    figure("flips during the range", real'(flips_in_range), "flips");
    figure("worst software flip", real'(worst_flip), "cycles");
    figure("its bound", real'(worst_flip_bound), "cycles");
    figure("worst HostRd", real'(device.host_read_max), "cycles");
    figure("snoops", real'(snoops_sent), "snoops");
    void'(sea_tb_report::check(
        done && range_time <= limit,
        "dir_maint_flips",
        $sformatf(
            "longest of %0d ranges of %0d lines took %0d cycles (done %0d), T_range %0d with home latency %0d, %0d flips meanwhile",
            commands,
            RANGE_LINES,
            range_time,
            done,
            limit,
            latency,
            flips_in_range)
    ));
    void'(sea_tb_report::check(
        late_flips == 0 && device.late_host_requests == 0,
        "dir_maint_flips",
        $sformatf(
            "%0d software flips and %0d HostRd past their bounds",
            late_flips,
            device.late_host_requests)
    ));
    void'(sea_tb_report::check(
        flips_in_range >= MIN_FLIPS && software_flips > 0 && host_flips > 0 && engine_requests > 1000,
        "dir_maint_flips",
        $sformatf(
            "thin run: %0d flips during the range, %0d software, %0d host, %0d engine requests",
            flips_in_range,
            software_flips,
            host_flips,
            engine_requests)
    ));
    finish();
  endtask
endclass
