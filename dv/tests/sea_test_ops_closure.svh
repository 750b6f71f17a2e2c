// a maintenance range and a software flip on one device-bias page while engine misses to it,
// slowed at device memory, hold the wait entries: the maintenance offers reach the banks first,
// the flip's follow, and both commands must finish with every offer held until taken
class sea_test_dir_ops_closure extends sea_test_dmaint_base;
  localparam int unsigned PAGE = 2;
  localparam int unsigned REQUESTS = 48;
  localparam int unsigned TARGETS = 24;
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

    // engine misses wait long at device memory and keep their wait entries
    devmem.read_latency = 1500;
    for (int unsigned i = 0; i < REQUESTS; i++) begin
      line = device_line(PAGE, (i * 5) % TARGETS);
      if (i % 4 == 3) begin
        item = env.store_item({line, 6'd0}, random_beat());
      end else begin
        item = env.load_item({line, 6'd0}, 2);
      end
      items.push_back(item);
      touch(line);
    end
    fork
      foreach (items[i]) begin
        env.masters[port_of(i)].post(items[i]);
      end
    join_none
    env.wait_cycles(200);

    // the range's operations wait for entries at the banks, then the flip's arrive
    maint.program_range(device_line(PAGE, 0), 64);
    maint.start_checked(MAINT_CLEAN_INV, 1'b0, "clean-invalidate of the page before its flip");
    env.wait_cycles(60);
    flip(PAGE, 1'b0, started);
    wait_flip(40000);
    flip_done = longint'(sea_tb_report::cycle) - started;
    devmem.read_latency = LATENCY;
    maint.wait_done("clean-invalidate of the page before its flip", 20000, done);
    foreach (items[i]) begin
      items[i].wait_done();
    end
    void'(sea_tb_report::check(
        !table_bit(PAGE), "dir_ops_closure", "the table still shows device bias"
    ));
    void'(sea_tb_report::check(
        done && maint.failed_commands == 0,
        "dir_ops_closure",
        "the clean-invalidate did not finish"
    ));
    figure("flip behind a maintenance range", real'(flip_done), "cycles");
    finish();
  endtask
endclass
