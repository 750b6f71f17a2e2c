// dir_reset_devmem with host traffic at once: each reset comes while engines load and store
// device-bias lines, the second agent's loads of host-bias lines wait on HostRd, the master has
// reads and writes out and a flip runs. The first accesses after each reset go to host memory,
// a host-bias and a device-bias line, as a load, a partial store or a fetch-add. The second
// agent only loads, so device memory stays the one copy of every device line across the reset.
class sea_test_dir_reset_devmem_host extends sea_test_dir_reset_devmem;
  function new(sea_tb_env env);
    super.new(env);
    test_name = "dir_reset_devmem_host";
  endfunction

  function sea_axi_item first_access(int unsigned round, int unsigned port);
    logic [LINE_ADDR_W-1:0] line;
    case ((round + port) % 3)
      0: line = fresh_line(4000 + round * MAX_PORTS + port, port % sea_tb_cfg::banks);
      1: line = device_line(3, 32 + (round * MAX_PORTS + port) % 32);
      default: line = device_line(0, 32 + (round * MAX_PORTS + port) % 32);
    endcase
    env.model.init_line(line);
    touch(line);
    case ((round + 2 * port + round / 3) % 3)
      0: return env.load_item({line, 6'd0}, 2);
      1: return env.store_item({line, 6'd32}, random_beat(), $urandom);
      default: return env.atomic_item(WOP_FETCH_ADD, {line, 6'd8}, 1'b1, 64'(port + 1));
    endcase
  endfunction

  virtual task body();
    sea_axi_item first[$];
    sea_axi_item item;
    longint started;
    longint reset_cycle;
    logic [LINE_ADDR_W-1:0] line;
    logic [31:0] status;
    bit outstanding;
    open_device_window();
    devmem.read_latency  = 150;
    devmem.write_latency = 150;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned page;
      page = round % 3;

      // dirty lines of the page, then its flip, engine traffic to the device-bias pages and
      // host loads of host-bias page 3
      if (table_bit(page)) begin
        for (int unsigned i = 0; i < 12; i++) begin
          store_line(port_of(i), device_line(page, i), random_line(), item);
        end
      end
      flip(page, !table_bit(page), started);
      for (int unsigned i = 0; i < 16; i++) begin
        line = device_line(i % 2 ? 0 : 2, 16 + i + round * 16);
        env.model.init_line(line);
        touch(line);
        item = i % 3 == 0 ? env.store_item({line, 6'd0}, random_beat()) :
            env.load_item({line, 6'd0}, 2);
        env.masters[port_of(i)].post(item);
      end
      for (int unsigned i = 0; i < 4; i++) begin
        line = device_line(3, i + round * 4);
        env.model.init_line(line);
        touch(line);
        env.host.peer.start(line, PEER_LOAD);
      end

      // reset once the master has reads and writes out, a host load waits and the flip runs
      outstanding = 1'b0;
      repeat (2000) begin
        env.wait_cycles(1);
        if (devmem.reads.size() != 0 && devmem.writes.size() + devmem.aw_waiting.size() != 0 &&
            env.host.peer.outstanding() != 0) begin
          outstanding = 1'b1;
          break;
        end
      end
      env.apb.read_ok(REG_FLIP_STATUS, status);
      void'(sea_tb_report::check(
          outstanding && status[0],
          test_name,
          $sformatf(
              "round %0d: reset with %0d reads, %0d writes, %0d host loads out, FLIP_STATUS 0x%0h",
              round,
              devmem.reads.size(),
              devmem.writes.size(),
              env.host.peer.outstanding(),
              status)
      ));
      reset_cycle = longint'(sea_tb_report::cycle);
      env.hold_reset(4);

      // device memory is the only copy now
      foreach (touched[i]) begin
        if (device.owns(touched[i])) begin
          env.model.restart_line(touched[i]);
        end
      end
      device.direct.delete();
      for (int unsigned p = 0; p < DEV_PAGES; p++) begin
        device.set_table(DEV_BASE + p, table_bit(p));
      end

      // one access on every port for the first cycle of link up, then the windows
      first.delete();
      for (int unsigned p = 0; p < env.ports; p++) begin
        item = first_access(round, p);
        env.masters[p].post(item);
        first.push_back(item);
      end
      env.apb.set_host_window(env.window_base, env.window_limit);
      reopen_window();
      foreach (first[i]) begin
        first[i].wait_done();
      end
      void'(sea_tb_report::check(
          env.watch.link_reset_ack_cycle > reset_cycle, test_name, "no LinkResetAck after the reset"
      ));
      foreach (first[i]) begin
        void'(sea_tb_report::check(
            first[i].issue_cycle > env.watch.link_reset_ack_cycle &&
                                   first[i].issue_cycle <= env.watch.link_reset_ack_cycle + 2 &&
                                   (first[i].kind == AXI_READ ? first[i].rresp[0] :
                                    first[i].bresp) == RESP_OKAY,
            test_name,
            $sformatf(
                "round %0d port %0d: first access accepted at cycle %0d, LinkResetAck at %0d, response %0d",
                round,
                i,
                first[i].issue_cycle,
                env.watch.link_reset_ack_cycle,
                first[i].kind == AXI_READ ? first[i].rresp[0] : first[i].bresp)
        ));
      end
      peer_wait();

      // flips run again after the reset
      flip(page, !table_bit(page), started);
      wait_flip();
    end
    devmem.read_latency  = LATENCY;
    devmem.write_latency = LATENCY;
    finish();
  endtask
endclass

// A range clean of a page while a flip of the page to host bias runs and engine misses to the
// page, held by its mark, fill the bank's wait buffer. The memory is always ready with
// L_r = L_w = 40, so the flip must end within T_flip. The clean waits on the held misses for
// the flip's end, so its bound is T_range with the flip's T_line terms and the flip's time
// added. Every request then finishes within the test's watchdog.
class sea_test_dir_maint_flip_bound extends sea_test_perf_flip_bound;
  localparam int unsigned PAGE = 2;
  localparam int unsigned DIRTY_LINES = 16;
  localparam int unsigned HELD_LINES = 16;
  localparam int unsigned REQUESTS = 40;
  localparam int unsigned T_LINE = 24;
  sea_maint_driver maint;

  function new(sea_tb_env env);
    super.new(env);
    budget = 400000;
    test_name = "dir_maint_flip_bound";
    maint = new(env);
    maint.outcome.device = device;
    maint.outcome.devmem = devmem;
  endfunction

  // the home's longest request to last grant beat seen in the test
  function longint unsigned home_latency();
    longint unsigned longest;
    longest = 0;
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].answered >= 0 &&
          env.watch.requests[i].answered - env.watch.requests[i].cycle > longest) begin
        longest = env.watch.requests[i].answered - env.watch.requests[i].cycle;
      end
    end
    return longest + longint'(env.host.home.delay_max[H2D_DATA]);
  endfunction

  function longint unsigned range_bound(longint unsigned lines, longint unsigned waiting,
                                        longint unsigned latency);
    longint unsigned waits;
    waits = sea_tb_cfg::mshrs / sea_tb_cfg::banks + 8;
    return T_LINE * ceil_div(lines, sea_tb_cfg::banks) + (waiting + 1) * waits * (latency + 12) +
        latency;
  endfunction

  virtual task body();
    sea_axi_item items[$];
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    logic [31:0] status;
    longint started;
    longint clean_started;
    longint unsigned flip_time;
    longint unsigned clean_time;
    longint unsigned flip_limit;
    longint unsigned clean_limit;
    bit done;
    open_device_window();
    maint.start();
    for (int unsigned i = 0; i < DIRTY_LINES; i++) begin
      store_line(port_of(i), device_line(PAGE, i), random_line(), item);
    end

    // the flip, then misses to absent lines of the page that its mark holds
    flip(PAGE, 1'b0, started);
    for (int unsigned i = 0; i < REQUESTS; i++) begin
      line = device_line(PAGE, DIRTY_LINES + i % HELD_LINES);
      env.model.init_line(line);
      touch(line);
      item = i % 5 == 4 ? env.store_item({line, 6'd0}, random_beat()) :
          env.load_item({line, 6'd0}, 2);
      items.push_back(item);
    end
    fork
      foreach (items[i]) begin
        env.masters[port_of(i)].post(items[i]);
      end
    join_none
    env.wait_cycles(20);
    maint.program_range(device_line(PAGE, 0), 64);
    clean_started = longint'(sea_tb_report::cycle);
    maint.start_checked(MAINT_CLEAN, 1'b0, "clean of the page under its flip");

    // the flip from FLIP_CMD to the first FLIP_STATUS read that shows DONE
    flip_time = 0;
    repeat (20000 / 4) begin
      env.apb.read_ok(REG_FLIP_STATUS, status);
      if (status[1]) begin
        flip_time = longint'(sea_tb_report::cycle) - started;
        env.apb.write_ok(REG_FLIP_STATUS, 32'h6);
        break;
      end
      env.wait_cycles(4);
    end
    maint.wait_done("clean of the page under its flip", 60000, done);
    clean_time = longint'(sea_tb_report::cycle) - clean_started;
    foreach (items[i]) begin
      items[i].wait_done();
    end

    flip_limit = flip_bound();
    clean_limit = range_bound(64, DIRTY_LINES + HELD_LINES, home_latency()) +
        T_LINE * ceil_div(64, sea_tb_cfg::banks) + flip_time;
    figure("flip under a clean and held misses", real'(flip_time), "cycles");
    figure("clean of the flipping page", real'(clean_time), "cycles");
    void'(sea_tb_report::check(
        flip_time != 0 && flip_time <= flip_limit && !status[2],
        test_name,
        $sformatf(
            "flip took %0d cycles (0 is none), T_flip %0d, FLIP_STATUS 0x%0h",
            flip_time,
            flip_limit,
            status)
    ));
    void'(sea_tb_report::check(
        done && maint.failed_commands == 0 && clean_time <= clean_limit,
        test_name,
        $sformatf(
            "clean took %0d cycles, bound %0d", clean_time, clean_limit)
    ));
    void'(sea_tb_report::check(!table_bit(PAGE), test_name, "the table still shows device bias"));
    finish();
  endtask
endclass
