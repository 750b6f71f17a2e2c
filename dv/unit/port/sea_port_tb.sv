module sea_port_tb;
  import sea_pkg::*;
  import sea_port_tb_pkg::*;

  localparam int unsigned PORTS = 2;
  localparam int unsigned BANKS = 2;

  logic       clk;
  logic       rst_n;
  logic       enable;
  window_t    host_window;
  window_t    dev_window;
  string      test_name;
  int         seed;
  environment env;

  sea_port_tb_if axi[PORTS] (.clk(clk));
  sea_req_if port_req[PORTS*BANKS] ();
  sea_req_if bank_req[BANKS] ();
  sea_rsp_if bank_rsp[BANKS] ();
  sea_rsp_if port_rsp[PORTS] ();
  sea_rsp_if port_rsp_second[PORTS] ();

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    report::cycle <= report::cycle + 1;
  end

  // the walker unit takes every hint at once
  sea_pf_hint_if hint[PORTS] ();

  for (genvar p = 0; p < PORTS; p++) begin : g_hint
    assign hint[p].ready = 1'b1;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    sea_port #(
        .PORT_INDEX(p),
        .BANKS     (BANKS)
    ) u_port (
        .clk          (clk),
        .rst_n        (rst_n),
        .enable       (enable && rst_n),
        .host_window  (host_window),
        .dev_window   (dev_window),
        .s_axi_awvalid(axi[p].awvalid),
        .s_axi_awready(axi[p].awready),
        .s_axi_awid   (axi[p].awid),
        .s_axi_awaddr (axi[p].awaddr),
        .s_axi_awlen  (axi[p].awlen),
        .s_axi_awsize (axi[p].awsize),
        .s_axi_awburst(axi[p].awburst),
        .s_axi_awuser (axi[p].awuser),
        .s_axi_wvalid (axi[p].wvalid),
        .s_axi_wready (axi[p].wready),
        .s_axi_wdata  (axi[p].wdata),
        .s_axi_wstrb  (axi[p].wstrb),
        .s_axi_wlast  (axi[p].wlast),
        .s_axi_bvalid (axi[p].bvalid),
        .s_axi_bready (axi[p].bready),
        .s_axi_bid    (axi[p].bid),
        .s_axi_bresp  (axi[p].bresp),
        .s_axi_arvalid(axi[p].arvalid),
        .s_axi_arready(axi[p].arready),
        .s_axi_arid   (axi[p].arid),
        .s_axi_araddr (axi[p].araddr),
        .s_axi_arlen  (axi[p].arlen),
        .s_axi_arsize (axi[p].arsize),
        .s_axi_arburst(axi[p].arburst),
        .s_axi_aruser (axi[p].aruser),
        .s_axi_rvalid (axi[p].rvalid),
        .s_axi_rready (axi[p].rready),
        .s_axi_rid    (axi[p].rid),
        .s_axi_rdata  (axi[p].rdata),
        .s_axi_rresp  (axi[p].rresp),
        .s_axi_rlast  (axi[p].rlast),
        .bank_req     (port_req[p*BANKS+:BANKS]),
        .rsp          (port_rsp[p]),
        .rsp_second   (port_rsp_second[p]),
        .hint         (hint[p])
    );
  end

  sea_xbar #(
      .PORTS(PORTS),
      .BANKS(BANKS)
  ) u_xbar (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_req       (port_req),
      .bank_req       (bank_req),
      .bank_rsp       (bank_rsp),
      .port_rsp       (port_rsp),
      .port_rsp_second(port_rsp_second)
  );

  // environment
  initial begin
    env = new(PORTS);
    tb_banks = BANKS;
    env.banks = new[BANKS];
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_master
    initial begin
      #1;
      env.masters[p] = new($sformatf("port%0d", p), axi[p], env.models[p]);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    initial begin
      #1;
      env.banks[b] = new(b, axi[0], bank_req[b], bank_rsp[b], env.bank_memory);
    end
  end

  // directed and random tests
  function automatic logic [ADDR_W-1:0] line_address(int p, int line);
    return env.region(p) + ADDR_W'(line * LINE_BYTES);
  endfunction

  task automatic test_bursts();
    logic [ADDR_W-1:0] base;
    for (int p = 0; p < PORTS; p++) begin
      base = line_address(p, 4);
      for (int size = 0; size <= 5; size++) begin
        for (int len = 0; len < 40; len += 7) begin
          env.masters[p].add(make_write(
                             env.models[p],
                             6'(size),
                             base + ADDR_W'(size * 256 + 3 * len),
                             8'(len),
                             3'(size),
                             2'b01,
                             1'b0
                             ));
          env.masters[p].add(
              make_read(6'(size + 8), base + ADDR_W'(size * 256 + 3 * len), 8'(len), 3'(size), 2'b01
              ));
        end
        for (int wrap = 1; wrap <= 15; wrap = wrap * 2 + 1) begin
          env.masters[p].add(make_write(
                             env.models[p],
                             6'(size),
                             base + ADDR_W'(size * 512 + 8 * 32),
                             8'(wrap),
                             3'(size),
                             2'b10,
                             1'b0
                             ));
          env.masters[p].add(make_read(
                             6'(size + 8),
                             base + ADDR_W'(size * 512 + (40 >> (5 - size) << size)),
                             8'(wrap),
                             3'(size),
                             2'b10
                             ));
        end
      end
    end
    env.wait_idle(40000);
  endtask

  task automatic test_narrow();
    logic [ADDR_W-1:0] addr;
    logic [2:0] size;
    for (int i = 0; i < 120; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        size = 3'($urandom_range(5));
        addr = line_address(p, $urandom_range(15)) + ADDR_W'($urandom_range(63));
        if ($urandom_range(1)) begin
          env.masters[p].add(
              make_write(
              env.models[p], 6'($urandom_range(3)), addr, 8'($urandom_range(9)), size, 2'b01, 1'b1
              ));
        end else begin
          env.masters[p].add(make_read(
                             6'($urandom_range(3)), addr, 8'($urandom_range(9)), size, 2'b01));
        end
      end
    end
    env.wait_idle(40000);
  endtask

  // stores to one bank while it takes nothing: the third and fourth lines to one address
  // merge, and a read between two stores to a line keeps them apart
  task automatic test_merge();
    int stores;
    burst first;
    burst between;
    burst second;
    logic [ADDR_W-1:0] line_x;
    env.wait_idle(1000);
    env.banks[0].stall = 1'b1;
    env.wait_cycles(4);
    stores = env.banks[0].stores;
    line_x = line_address(0, 6);
    env.masters[0].add(make_write(env.models[0], 6'd1, line_address(0, 0), 8'd1, 3'd5, 2'b01, 0));
    env.masters[0].add(make_write(env.models[0], 6'd2, line_address(0, 2), 8'd1, 3'd5, 2'b01, 0));
    env.masters[0].add(make_write(env.models[0], 6'd3, line_x, 8'd0, 3'd5, 2'b01, 1));
    env.masters[0].add(make_write(env.models[0], 6'd6, line_address(0, 9), 8'd1, 3'd5, 2'b01, 0));
    env.masters[0].add(make_write(env.models[0], 6'd4, line_x, 8'd1, 3'd5, 2'b01, 1));
    env.wait_cycles(100);
    env.banks[0].stall = 1'b0;
    env.wait_idle(2000);
    env.masters[0].add(make_read(6'd5, line_x, 8'd1, 3'd5, 2'b01));
    env.wait_idle(2000);
    report::check(env.banks[0].stores - stores == 3, $sformatf(
                  "merge: %0d stores reached the bank, expected 3", env.banks[0].stores - stores));

    env.banks[0].stall = 1'b1;
    env.wait_cycles(4);
    stores = env.banks[0].stores;
    env.masters[0].add(make_write(env.models[0], 6'd1, line_address(0, 0), 8'd1, 3'd5, 2'b01, 0));
    env.masters[0].add(make_write(env.models[0], 6'd2, line_address(0, 2), 8'd1, 3'd5, 2'b01, 0));
    first = make_write(env.models[0], 6'd3, line_x, 8'd0, 3'd5, 2'b01, 1);
    between = make_read(6'd5, line_x, 8'd1, 3'd5, 2'b01);
    second = make_write(env.models[0], 6'd4, line_x, 8'd1, 3'd5, 2'b01, 1);
    between.after = first;
    second.after = between;
    env.masters[0].add(first);
    env.masters[0].add(between);
    env.masters[0].add(second);
    env.wait_cycles(100);
    env.banks[0].stall = 1'b0;
    env.wait_idle(2000);
    env.masters[0].add(make_read(6'd5, line_x, 8'd1, 3'd5, 2'b01));
    env.wait_idle(2000);
    report::check(
        env.banks[0].stores - stores == 4, $sformatf(
        "merge past a read: %0d stores reached the bank, expected 4", env.banks[0].stores - stores
        ));
  endtask

  // many reads with few ids while the banks answer late and out of order
  task automatic test_id_order();
    foreach (env.banks[b]) begin
      env.banks[b].delay_max = 80;
    end
    for (int i = 0; i < 150; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        if ($urandom_range(3) == 0) begin
          env.masters[p].add(make_write(
                             env.models[p],
                             6'($urandom_range(
                                 1
                             )),
                             line_address(
                                 p, $urandom_range(31)
                             ),
                             8'($urandom_range(
                                 3
                             )),
                             3'd5,
                             2'b01,
                             1'b1
                             ));
        end else begin
          env.masters[p].add(make_read(
                             6'($urandom_range(
                                 1
                             )),
                             line_address(
                                 p, $urandom_range(31)
                             ),
                             8'($urandom_range(
                                 3
                             )),
                             3'd5,
                             2'b01
                             ));
        end
      end
    end
    env.wait_idle(60000);
  endtask

  task automatic test_atomics();
    logic [ADDR_W-1:0] addr;
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < 40; i++) begin
        addr = line_address(p, $urandom_range(7)) + ADDR_W'($urandom_range(7) * 8);
        env.masters[p].add(make_write(
                           env.models[p], 6'd1, addr & ~ADDR_W'(31), 8'd0, 3'd5, 2'b01, 1'b0));
        env.masters[p].add(make_atomic(
                           6'(48 + i % 4),
                           addr + ADDR_W'(4 * (i % 2)),
                           3'(2 + i % 2),
                           3'(1 + i % 3),
                           {2{$urandom}},
                           (i % 6 == 5) ? {2{$urandom}} : '0,
                           1'b1
                           ));
        env.masters[p].add(make_read(6'd2, addr & ~ADDR_W'(63), 8'd1, 3'd5, 2'b01));
        env.wait_idle(4000);
      end
      // a compare-swap that matches: swap in a known value, then compare against it
      addr = line_address(p, 9);
      env.masters[p].add(make_atomic(6'd50, addr, 3'd3, 3'(WOP_SWAP), 64'h1122334455667788, '0, 1));
      env.masters[p].add(make_atomic(
                         6'd51, addr, 3'd3, 3'(WOP_CMP_SWAP), 64'h99, 64'h1122334455667788, 1));
      env.masters[p].add(make_atomic(6'd52, addr + 4, 3'd2, 3'(WOP_CMP_SWAP), 64'h7, 64'h0, 1));
      env.masters[p].add(make_read(6'd2, addr, 8'd0, 3'd5, 2'b01));
      env.wait_idle(4000);
      // malformed: length, size, alignment, strobes; outside the map
      env.masters[p].add(make_atomic(6'd53, addr + 2, 3'd2, 3'(WOP_FETCH_ADD), 64'h1, '0, 1));
      env.masters[p].add(make_atomic(6'd54, addr, 3'd1, 3'(WOP_SWAP), 64'h1, '0, 1));
      env.masters[p].add(make_atomic(6'd55, addr + 8, 3'd3, 3'(WOP_SWAP), 64'h1, '0, 0));
      begin
        burst item;
        item = make_atomic(6'd56, addr, 3'd2, 3'(WOP_SWAP), 64'h1, '0, 1);
        item.len = 8'd1;
        item.wdata.push_back('0);
        item.wstrb.push_back('0);
        env.masters[p].add(item);
      end
      env.masters[p].add(make_atomic(6'd57, {DEV_LIMIT, 12'h040}, 3'd3, 3'(WOP_SWAP), 64'h1, '0, 1
                         ));
      env.masters[p].add(make_read(6'd2, addr, 8'd1, 3'd5, 2'b01));
      env.wait_idle(4000);
    end
  endtask

  task automatic test_hints();
    for (int p = 0; p < PORTS; p++) begin
      env.masters[p].add(make_hint(6'd1, 1'b1));
      env.masters[p].add(make_hint(6'd1, 1'b0));
      env.masters[p].add(make_read(6'd1, line_address(p, 1), 8'd0, 3'd5, 2'b01));
      env.masters[p].add(make_hint(6'd2, 1'b1));
    end
    env.wait_idle(2000);
  endtask

  task automatic test_errors();
    logic [ADDR_W-1:0] base;
    for (int p = 0; p < PORTS; p++) begin
      base = line_address(p, 0);
      env.add_error_line(base[ADDR_W-1:LINE_OFF_W] + 12);
      // outside both windows, and in the device window
      env.masters[p].add(make_write(env.models[p], 6'd1, {HOST_LIMIT, 12'h100}, 8'd3, 3'd5, 2'b01, 0
                         ));
      env.masters[p].add(make_read(6'd1, {HOST_LIMIT, 12'h100}, 8'd3, 3'd5, 2'b01));
      env.masters[p].add(
          make_write(env.models[p], 6'd1, {DEV_BASE + PAGE_W'(p), 12'h0}, 8'd3, 3'd5, 2'b01, 0));
      env.masters[p].add(make_read(6'd1, {DEV_BASE + PAGE_W'(p), 12'h0}, 8'd3, 3'd5, 2'b01));
      // 4 KiB crossing, fixed, bad wrap length and alignment, reserved opcodes
      env.masters[p].add(make_write(env.models[p], 6'd2, base + 'hfc0, 8'd3, 3'd5, 2'b01, 0));
      env.masters[p].add(make_read(6'd2, base + 'hfe0, 8'd1, 3'd5, 2'b01));
      env.masters[p].add(make_write(env.models[p], 6'd2, base, 8'd3, 3'd5, 2'b00, 0));
      env.masters[p].add(make_read(6'd2, base, 8'd3, 3'd5, 2'b00));
      env.masters[p].add(make_read(6'd3, base, 8'd2, 3'd5, 2'b10));
      env.masters[p].add(make_write(env.models[p], 6'd3, base + 8, 8'd3, 3'd4, 2'b10, 0));
      env.masters[p].add(make_read(6'd3, base + 8, 8'd3, 3'd4, 2'b10));
      env.masters[p].add(make_reserved(6'd4, base, 3'd5));
      env.masters[p].add(make_reserved(6'd4, base, 3'd7));
      // a line whose bank answers with an error, within_cap a longer burst
      env.masters[p].add(make_write(env.models[p], 6'd5, base + 11 * 64, 8'd5, 3'd5, 2'b01, 0));
      env.masters[p].add(make_read(6'd5, base + 11 * 64, 8'd5, 3'd5, 2'b01));
      env.masters[p].add(make_read(6'd5, base, 8'd1, 3'd5, 2'b01));
    end
    env.wait_idle(8000);
  endtask

  // a read held behind a write whose data comes late does not hold reads to other lines
  task automatic test_read_pass();
    burst late;
    burst held;
    burst passing;
    burst same_id;
    logic [ADDR_W-1:0] line_x;
    logic [ADDR_W-1:0] line_y;
    logic [ADDR_W-1:0] line_z;
    env.wait_idle(1000);
    line_x = line_address(0, 20);
    line_y = line_address(0, 23);
    line_z = line_address(0, 25);
    late = make_write(env.models[0], 6'd1, line_x, 8'd1, 3'd5, 2'b01, 0);
    late.w_delay = 300;
    held = make_read(6'd2, line_x, 8'd1, 3'd5, 2'b01);
    passing = make_read(6'd3, line_y, 8'd1, 3'd5, 2'b01);
    same_id = make_read(6'd2, line_z, 8'd1, 3'd5, 2'b01);
    held.after = late;
    passing.after = held;
    same_id.after = passing;
    env.masters[0].add(late);
    env.masters[0].add(held);
    env.masters[0].add(passing);
    env.masters[0].add(same_id);
    env.wait_idle(3000);
    report::check(passing.done_cycle != 0 && passing.done_cycle < env.masters[0].w_release_cycle,
                  $sformatf(
                  "read pass: the read to another line finished at %0d, write data sent at %0d",
                  passing.done_cycle,
                  env.masters[0].w_release_cycle
                  ));
    report::check(env.banks[line_z[LINE_OFF_W]].first_load.exists(line_z[ADDR_W-1:LINE_OFF_W]
                  ) && env.banks[line_z[LINE_OFF_W]].first_load[line_z[ADDR_W-1:LINE_OFF_W]] <
                      env.masters[0].w_release_cycle,
                  "read pass: a read with the held read's id did not reach its bank early");
    report::check(held.done_cycle > env.masters[0].w_release_cycle,
                  "read pass: the held read finished total the write data was sent");
    report::check(same_id.done_cycle >= held.done_cycle,
                  "read pass: same-id reads returned out of order");
  endtask

  // 4 KiB reads, more lines than reorder slots, one of them behind a write with late data and
  // atomics whose r beats wait
  task automatic test_long_burst();
    burst late;
    burst long_read;
    burst item;
    logic [ADDR_W-1:0] page;
    env.wait_idle(1000);
    foreach (env.masters[p]) begin
      env.masters[p].ready_percent = 30;
    end
    page = env.region(0) + ADDR_W'('h2000);
    late = make_write(env.models[0], 6'd1, page + ADDR_W'(60 * 64), 8'd1, 3'd5, 2'b01, 0);
    late.w_delay = 400;
    long_read = make_read(6'd2, page, 8'd127, 3'd5, 2'b01);
    long_read.after = late;
    for (int i = 0; i < 6; i++) begin
      item = make_atomic(6'(48 + i), page + ADDR_W'(i * 8), 3'd3, 3'(WOP_FETCH_ADD), 64'(i + 1), '0,
                         1'b1);
      env.masters[0].add(item);
    end
    env.masters[0].add(late);
    env.masters[0].add(long_read);
    env.masters[0].add(make_read(6'd3, page, 8'd127, 3'd5, 2'b01));
    env.masters[1].add(make_read(6'd2, env.region(1), 8'd127, 3'd5, 2'b01));
    env.masters[1].add(make_read(6'd2, env.region(1) + 'h1000, 8'd255, 3'd4, 2'b01));
    env.wait_idle(20000);
    report::check(long_read.done_cycle > env.masters[0].w_release_cycle,
                  "long burst: the read finished before the write data it waits for was sent");
  endtask

  // one port writing half lines to every bank with nothing pushing back: stores should leave
  // at about one a cycle
  task automatic test_store_rate();
    int count;
    longint first;
    longint last;
    real rate;
    count = 200;
    foreach (env.banks[b]) begin
      env.banks[b].ready_percent = 100;
      env.banks[b].delay_max = 0;
    end
    env.masters[0].valid_percent = 100;
    env.masters[0].ready_percent = 100;
    for (int i = 0; i < count; i++) begin
      env.masters[0].add(
          make_write(env.models[0], 6'(i % 8), line_address(0, i % 256), 8'd0, 3'd5, 2'b01, 1'b0));
    end
    env.wait_idle(5000);
    first = env.banks[0].first_store_cycle;
    last  = 0;
    foreach (env.banks[b]) begin
      if (env.banks[b].first_store_cycle < first) begin
        first = env.banks[b].first_store_cycle;
      end
      if (env.banks[b].last_store_cycle > last) begin
        last = env.banks[b].last_store_cycle;
      end
    end
    rate = real'(count) / real'(last - first + 1);
    $display("figure: stores a cycle from one port %0.2f", rate);
    report::check(rate >= 0.9, $sformatf("store rate %0.2f a cycle, expected at least 0.9", rate));
  endtask

  // a device window reaching past 64 GiB above its base ends there; the port gets the window
  // as the register block drives it, and the models take the register as software wrote it
  task automatic test_device_cap();
    logic [PAGE_W-1:0] limit;
    logic [ADDR_W-1:0] within_cap;
    logic [ADDR_W-1:0] beyond;
    env.wait_idle(1000);
    limit = DEV_BASE + PAGE_W'(1 << 24) + PAGE_W'(16);
    dev_window.limit = DEV_BASE + PAGE_W'(1 << 24);
    foreach (env.models[p]) begin
      env.models[p].dev_limit = limit;
    end
    env.wait_cycles(4);
    within_cap = {DEV_BASE + PAGE_W'((1 << 24) - 1), 12'h0};
    beyond = {DEV_BASE + PAGE_W'(1 << 24), 12'h0};
    for (int p = 0; p < PORTS; p++) begin
      env.masters[p].add(make_read(6'd1, within_cap + ADDR_W'(p * 128), 8'd1, 3'd5, 2'b01));
      env.masters[p].add(make_read(6'd1, beyond + ADDR_W'(p * 128), 8'd1, 3'd5, 2'b01));
      env.masters[p].add(make_write(
                         env.models[p], 6'd2, beyond + ADDR_W'(p * 128), 8'd1, 3'd5, 2'b01, 0));
      env.masters[p].add(make_write(
                         env.models[p], 6'd2, within_cap + ADDR_W'(p * 128), 8'd1, 3'd5, 2'b01, 0));
    end
    env.wait_idle(4000);
  endtask

  // no port is ready while it is closed; queued traffic goes once it opens
  task automatic test_closed();
    enable = 1'b0;
    foreach (env.masters[p]) begin
      env.masters[p].enabled = 1'b0;
      env.masters[p].add(make_write(env.models[p], 6'd1, line_address(p, 3), 8'd1, 3'd5, 2'b01, 0));
      env.masters[p].add(make_read(6'd1, line_address(p, 3), 8'd1, 3'd5, 2'b01));
    end
    env.wait_cycles(60);
    enable = 1'b1;
    foreach (env.masters[p]) begin
      env.masters[p].enabled = 1'b1;
    end
    env.wait_idle(2000);
  endtask

  // random mix with backpressure everywhere
  task automatic test_random(int count);
    int kind;
    logic [ADDR_W-1:0] addr;
    logic [2:0] size;
    logic [1:0] burst_type;
    logic [7:0] len;
    burst item;
    burst atomics[int];
    int id;
    foreach (env.banks[b]) begin
      env.banks[b].ready_percent = 30 + $urandom_range(70);
      env.banks[b].delay_max = $urandom_range(40);
    end
    for (int p = 0; p < PORTS; p++) begin
      addr = line_address(p, $urandom_range(47));
      env.add_error_line(addr[ADDR_W-1:LINE_OFF_W]);
    end
    foreach (env.masters[p]) begin
      env.masters[p].ready_percent = 40 + $urandom_range(60);
      env.masters[p].valid_percent = 40 + $urandom_range(60);
    end
    for (int i = 0; i < count; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        kind = $urandom_range(99);
        size = ($urandom_range(2) == 0) ? 3'($urandom_range(5)) : 3'd5;
        burst_type = ($urandom_range(4) == 0) ? 2'b10 : 2'b01;
        len = 8'($urandom_range(($urandom_range(7) == 0) ? 40 : 4));
        if (burst_type == 2'b10) begin
          len = 8'((2 << $urandom_range(3)) - 1);
        end
        addr = line_address(p, $urandom_range(47)) + ADDR_W'($urandom_range(63));
        if (burst_type == 2'b10) begin
          addr = addr & ~((ADDR_W'(1) << size) - 1);
        end
        if ($urandom_range(49) == 0) begin
          addr = {HOST_LIMIT + PAGE_W'(2), addr[PAGE_OFF_W-1:0]};
        end
        if ($urandom_range(49) == 0) begin
          burst_type = 2'b00;
        end
        if (kind < 45) begin
          env.masters[p].add(make_read(6'($urandom_range(7)), addr, len, size, burst_type));
        end else if (kind < 90) begin
          env.masters[p].add(
              make_write(
              env.models[p], 6'($urandom_range(7)), addr, len, size, burst_type, $urandom_range(1)
              ));
        end else if (kind < 97) begin
          id = 48 + $urandom_range(7);
          if (!atomics.exists(id) || atomics[id].done_cycle != 0) begin
            size = 3'(2 + $urandom_range(1));
            addr = addr & ~((ADDR_W'(1) << size) - 1);
            item = make_atomic(
                6'(id),
                addr,
                size,
                3'(1 + $urandom_range(
                    2
                )),
                {2{$urandom}},
                {2{$urandom}},
                $urandom_range(
                    19) != 0
            );
            atomics[id] = item;
            env.masters[p].add(item);
          end
        end else begin
          env.masters[p].add(make_hint(6'($urandom_range(7)), $urandom_range(3) != 0));
        end
      end
      if (i % 50 == 49) begin
        env.wait_cycles(200);
      end
    end
    env.wait_idle(200000);
  endtask

  // reset in mid-traffic, then new traffic from the first cycle after it
  task automatic test_reset();
    foreach (env.masters[p]) begin
      for (int i = 0; i < 30; i++) begin
        env.masters[p].add(make_write(
                           env.models[p],
                           6'($urandom_range(
                               3
                           )),
                           line_address(
                               p, $urandom_range(15)
                           ),
                           8'd3,
                           3'd5,
                           2'b01,
                           1
                           ));
        env.masters[p].add(
            make_read(6'($urandom_range(3)), line_address(p, $urandom_range(15)), 8'd3, 3'd5, 2'b01
            ));
      end
    end
    env.wait_cycles(40 + $urandom_range(40));
    foreach (env.masters[p]) begin
      env.masters[p].stopped = 1'b1;
      env.masters[p].abandon();
    end
    foreach (env.banks[b]) begin
      env.banks[b].abandon();
    end
    rst_n = 1'b0;
    env.wait_cycles(3);
    // writes in flight at the reset may or may not have been performed, so the model takes the
    // bank memory as it stands
    foreach (env.models[p]) begin
      env.models[p].mem.copy_from(env.bank_memory);
    end
    foreach (env.banks[b]) begin
      env.banks[b].abandon();
    end
    rst_n = 1'b1;
    foreach (env.masters[p]) begin
      env.masters[p].stopped   = 1'b0;
      env.masters[p].completed = 0;
      for (int i = 0; i < 20; i++) begin
        env.masters[p].add(make_write(
                           env.models[p],
                           6'($urandom_range(
                               3
                           )),
                           line_address(
                               p, $urandom_range(15)
                           ),
                           8'd3,
                           3'd5,
                           2'b01,
                           1
                           ));
        env.masters[p].add(
            make_read(6'($urandom_range(3)), line_address(p, $urandom_range(15)), 8'd3, 3'd5, 2'b01
            ));
      end
    end
    env.wait_idle(20000);
  endtask

  // a wrap burst of four 32-byte beats from the middle of an even line L touches L, L + 1, L + 1
  // and L again; port 1 writes L whole while it runs, its data held back a swept number of cycles,
  // and L's bank holds both ports' requests a while. L must end as one of the two writes whole,
  // and the read must see both halves of L at once
  task automatic test_wrap_line(bit read);
    for (int delay = 0; delay < 32; delay++) begin
      burst wrap;
      burst whole;
      logic [ADDR_W-1:0] line;
      logic [LINE_ADDR_W-1:0] index;
      logic [LINE_W-1:0] previous;
      logic [LINE_W-1:0] result;
      logic [LINE_W-1:0] wrapped;
      logic [LINE_W-1:0] other;
      logic [LINE_W-1:0] seen;
      line = line_address(0, 200 + 4 * delay);
      index = line[ADDR_W-1:LINE_OFF_W];
      previous = env.bank_memory.get_line(index);
      if (read) begin
        wrap = make_read(6'd1, line + ADDR_W'(32), 8'd3, 3'd5, 2'b10);
        wrap.keep_data = 1'b1;
      end else begin
        wrap = make_write(env.models[0], 6'd1, line + ADDR_W'(32), 8'd3, 3'd5, 2'b10, 1'b0);
      end
      whole = make_write(env.models[1], 6'd2, line, 8'd1, 3'd5, 2'b01, 1'b0);
      whole.after = wrap;
      whole.w_delay = delay;
      // the line's bank stops taking requests for a while, so both ports queue theirs for it
      env.banks[index[0]].stall = 1'b1;
      env.masters[0].add(wrap);
      env.masters[1].add(whole);
      env.wait_cycles(48);
      env.banks[index[0]].stall = 1'b0;
      env.wait_idle(2000);
      result = env.bank_memory.get_line(index);
      other = {whole.wdata[1], whole.wdata[0]};
      if (read) begin
        seen = {wrap.got_data[0], wrap.got_data[3]};
        report::check(seen == previous || seen == other, $sformatf(
                      "wrap read of line %h, write %0d cycles later: halves %0s and %0s",
                      index, delay,
                      (wrap.got_data[3] == previous[BEAT_W-1:0]) ? "old" :
                      (wrap.got_data[3] == other[BEAT_W-1:0]) ? "new" : "unknown",
                      (wrap.got_data[0] == previous[LINE_W-1:BEAT_W]) ? "old" :
                      (wrap.got_data[0] == other[LINE_W-1:BEAT_W]) ? "new" : "unknown"));
      end else begin
        wrapped = {wrap.wdata[0], wrap.wdata[3]};
        report::check(result == wrapped || result == other, $sformatf(
                      "wrap write of line %h, write %0d cycles later: halves %0s and %0s",
                      index, delay,
                      (result[BEAT_W-1:0] == wrapped[BEAT_W-1:0]) ? "wrap" :
                      (result[BEAT_W-1:0] == other[BEAT_W-1:0]) ? "whole" : "unknown",
                      (result[LINE_W-1:BEAT_W] == wrapped[LINE_W-1:BEAT_W]) ? "wrap" :
                      (result[LINE_W-1:BEAT_W] == other[LINE_W-1:BEAT_W]) ? "whole" : "unknown"));
      end
    end
  endtask

  // a read of 31 lines holds 31 of the 32 read slots, and a wrap read from the upper half of a
  // line L that comes back to L takes the last one. The wrap read's lines answer at once, the
  // long read's late: all of them, or only its first. Both reads must complete. The write form
  // holds the store slots with a 31-line write whose stores are answered late, and reads both
  // writes back afterwards
  task automatic test_wrap_slots();
    for (int variant = 0; variant < 3; variant++) begin
      burst long_burst;
      burst wrap;
      burst item;
      logic [ADDR_W-1:0] long_base;
      logic [ADDR_W-1:0] wrap_line;
      logic [LINE_ADDR_W-1:0] index;
      long_base = env.region(0) + ADDR_W'((1 + 2 * variant) * 'h1000);
      wrap_line = env.region(0) + ADDR_W'((2 + 2 * variant) * 'h1000 + 'ha00);
      env.masters[0].valid_percent = 100;
      env.masters[0].ready_percent = 100;
      foreach (env.banks[b]) begin
        env.banks[b].ready_percent = 100;
        env.banks[b].line_delay.delete();
      end
      for (int n = 0; n < 31; n++) begin
        index = long_base[ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(n);
        env.banks[index[0]].line_delay[index] = (variant == 1 && n != 0) ? 2 : 600;
      end
      for (int n = 0; n < 2; n++) begin
        index = wrap_line[ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(n);
        env.banks[index[0]].line_delay[index] = 2;
      end
      if (variant < 2) begin
        long_burst = make_read(6'd1, long_base, 8'd61, 3'd5, 2'b01);
        wrap = make_read(6'd2, wrap_line + ADDR_W'(32), 8'd3, 3'd5, 2'b10);
        env.masters[0].add(long_burst);
        env.wait_cycles(1);
        env.masters[0].add(wrap);
      end else begin
        long_burst = make_write(env.models[0], 6'd1, long_base, 8'd61, 3'd5, 2'b01, 1'b0);
        wrap = make_write(env.models[0], 6'd2, wrap_line + ADDR_W'(32), 8'd3, 3'd5, 2'b10, 1'b0);
        env.masters[0].add(long_burst);
        env.masters[0].add(wrap);
        item = make_read(6'd3, long_base, 8'd61, 3'd5, 2'b01);
        item.after = wrap;
        env.masters[0].add(item);
        item = make_read(6'd3, wrap_line, 8'd1, 3'd5, 2'b01);
        env.masters[0].add(item);
      end
      env.wait_idle(20000);
      report::check(long_burst.done_cycle != 0 && wrap.done_cycle != 0, $sformatf(
                    "wrap slots, case %0d: the long burst %0s, the wrap burst %0s", variant,
                    (long_burst.done_cycle != 0) ? "completed" : "did not complete",
                    (wrap.done_cycle != 0) ? "completed" : "did not complete"));
    end
  endtask

  // the wrap read's entry in the handshake order table must stay its own until its return to
  // its first line L has been handled. A read of L and a read of 30 late lines come first, so
  // the wrap read's second line waits for a slot and its return waits for the second line's
  // beats; a read outside both windows arrives meanwhile. The wrap read must see OKAY and its
  // data on every beat, and the outside read DECERR on every beat with no line at a bank
  task automatic test_wrap_map();
    burst wrap;
    burst outside;
    logic [ADDR_W-1:0] wrap_line;
    logic [ADDR_W-1:0] long_base;
    logic [ADDR_W-1:0] outside_addr;
    logic [LINE_ADDR_W-1:0] index;
    wrap_line = env.region(0) + ADDR_W'('h8700);
    long_base = env.region(0) + ADDR_W'('h9000);
    outside_addr = {HOST_LIMIT + PAGE_W'(8), 12'h700};
    env.masters[0].valid_percent = 100;
    env.masters[0].ready_percent = 100;
    foreach (env.banks[b]) begin
      env.banks[b].ready_percent = 100;
    end
    for (int n = 0; n < 30; n++) begin
      index = long_base[ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(n);
      env.banks[index[0]].line_delay[index] = 600;
    end
    index = wrap_line[ADDR_W-1:LINE_OFF_W];
    env.banks[index[0]].line_delay[index] = 2;
    index = index + 1'b1;
    env.banks[index[0]].line_delay[index] = 200;
    env.masters[0].add(make_read(6'd4, wrap_line, 8'd1, 3'd5, 2'b01));
    env.wait_cycles(1);
    env.masters[0].add(make_read(6'd1, long_base, 8'd59, 3'd5, 2'b01));
    env.wait_cycles(7);
    wrap = make_read(6'd2, wrap_line + ADDR_W'(32), 8'd3, 3'd5, 2'b10);
    env.masters[0].add(wrap);
    env.wait_cycles(29);
    outside = make_read(6'd3, outside_addr, 8'd1, 3'd5, 2'b01);
    env.masters[0].add(outside);
    env.wait_idle(20000);
    index = outside_addr[ADDR_W-1:LINE_OFF_W];
    report::check(!env.banks[index[0]].first_load.exists(index), $sformatf(
                  "wrap map: line %h outside both windows reached its bank", index));
    report::check(wrap.r_seen == 4 && outside.r_seen == 2, $sformatf(
                  "wrap map: %0d of 4 wrap beats and %0d of 2 outside beats seen", wrap.r_seen,
                  outside.r_seen));
  endtask

  initial begin
    int total;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "rnd_mix";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    rst_n = 1'b0;
    enable = 1'b1;
    host_window.base = HOST_BASE;
    host_window.limit = HOST_LIMIT;
    dev_window.base = DEV_BASE;
    dev_window.limit = DEV_LIMIT;
    #2;
    foreach (env.masters[p]) begin
      fork
        automatic int index = p;
        env.masters[index].run();
      join_none
    end
    foreach (env.banks[b]) begin
      fork
        automatic int index = b;
        env.banks[index].run();
      join_none
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    case (test_name)
      "dir_bursts":      test_bursts();
      "dir_narrow":      test_narrow();
      "dir_merge":       test_merge();
      "dir_id_order":    test_id_order();
      "dir_atomics":     test_atomics();
      "dir_hints":       test_hints();
      "dir_errors":      test_errors();
      "dir_read_pass":   test_read_pass();
      "dir_long_burst":  test_long_burst();
      "perf_store_rate": test_store_rate();
      "dir_closed":      test_closed();
      "dir_device_cap":  test_device_cap();
      "dir_reset":       test_reset();
      "dir_wrap_write":  test_wrap_line(1'b0);
      "dir_wrap_read":   test_wrap_line(1'b1);
      "dir_wrap_slots":  test_wrap_slots();
      "dir_wrap_map":    test_wrap_map();
      "rnd_mix":         test_random(600);
      default:           report::check(1'b0, {"unknown test ", test_name});
    endcase

    total = env.completed();
    report::check(total > 0, "no transfer completed");
    $display("checks %0d, transfers %0d, errors %0d", report::checks, total, report::errors);
    $display("TEST %s %s", test_name, (report::errors == 0) ? "PASS" : "FAIL");
    $finish;
  end

endmodule
