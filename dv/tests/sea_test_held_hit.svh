// A flip to host bias of a failed page, shared by both sides, while engine stores upgrade two of
// its lines. The stores are swept one cycle at a time across the flush's operation on the first
// line. The second line's Upgrade goes just ahead and holds the first one in S3 while its shared
// copy moves, so the flush's operation closes up and enters S3 right behind the first Upgrade,
// reading the shared copy before the Upgrade's tag write reaches the array. Each flip and store
// must end, and at least one round must hold its Upgrade until the flip ends.
class sea_test_dir_flip_held_hit extends sea_test_closure_base;
  localparam int unsigned PAGE = 5;
  localparam int unsigned FIRST_DELAY = 28;
  localparam int ROUNDS = 32;

  function new(sea_tb_env env);
    super.new(env, "dir_flip_held_hit");
    budget = 600000;
    initial_bias = 8'b0010_0000;
  endfunction

  virtual task body();
    sea_axi_item item;
    sea_axi_item store;
    sea_axi_item ahead;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_ADDR_W-1:0] other;
    logic [31:0] status;
    longint started;
    longint flip_done;
    longint upgrade_cycle;
    int unsigned held;
    bit ended;
    bit slverr;
    open_device_window();
    held = 0;
    line = device_line(PAGE, 0);
    other = device_line(PAGE, 1);
    for (int round = 0; round < ROUNDS; round++) begin
      // a failed table read leaves the page flushed and in host bias, then both sides share
      // the two lines
      device.table_error_pages[DEV_BASE+PAGE] = 1'b1;
      fail_table_reads(0);
      peer_op(device_line(PAGE, 32 + round), PEER_LOAD);
      peer_op(line, PEER_LOAD);
      peer_op(other, PEER_LOAD);
      load_line(0, line, item);
      load_line(0, other, item);
      devmem.clear_injections();
      clear_error_log();

      // the stores are posted one cycle later each round, from a little before the flush
      // reaches the first line to a little after
      ahead = env.store_item({other, 6'd0}, random_beat());
      store = env.store_item({line, 6'd0}, random_beat());
      env.apb.write(REG_FLIP_PAGE_LO, 32'(DEV_BASE + PAGE), slverr);
      env.apb.write(REG_FLIP_PAGE_HI, 32'((DEV_BASE + PAGE) >> 32), slverr);
      env.apb.write(REG_FLIP_CMD, 32'h8000_0000, slverr);
      started = longint'(sea_tb_report::cycle);
      env.wait_cycles(FIRST_DELAY + round);
      env.masters[0].post(ahead);
      env.masters[0].post(store);
      wait_both(null, 8000, ended, status);
      if (!ended) begin
        return;
      end
      flip_done = longint'(sea_tb_report::cycle);
      wait_both_store(ahead);
      wait_both_store(store);
      if (!ahead.done || !store.done) begin
        return;
      end
      device.table_error_pages.delete(DEV_BASE + PAGE);

      // an upgrade held by the mark is sent only after the flip
      upgrade_cycle = 0;
      foreach (env.watch.requests[i]) begin
        if (env.watch.requests[i].line == line && env.watch.requests[i].op == DREQ_UPGRADE &&
            env.watch.requests[i].cycle >= started) begin
          upgrade_cycle = env.watch.requests[i].cycle;
        end
      end
      if (upgrade_cycle != 0 && upgrade_cycle + 32 >= flip_done) begin
        held++;
      end
      void'(sea_tb_report::check(
          ahead.bresp == RESP_OKAY && store.bresp == RESP_OKAY && !status[2] && !table_bit(PAGE),
          test_name,
          $sformatf(
              "round %0d: BRESP %0d and %0d, FLIP_STATUS 0x%0h, table bit %0d",
              round,
              ahead.bresp,
              store.bresp,
              status,
              table_bit(
                  PAGE
              ))
      ));
      peer_op(line, PEER_LOAD);
      peer_op(other, PEER_LOAD);
    end
    void'(sea_tb_report::check(
        held != 0, test_name, "no round held its upgrade under the flip's mark"
    ));
    sea_tb_report::info(test_name, $sformatf("%0d of %0d upgrades held by the mark", held, ROUNDS));
    finish();
  endtask
endclass
