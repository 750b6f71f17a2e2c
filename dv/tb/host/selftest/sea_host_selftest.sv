module sea_host_selftest;
  import sea_pkg::*;
  import sea_tb_report_pkg::*;
  import sea_host_tb_pkg::*;
  import sea_devmem_tb_pkg::*;
  import sea_host_selftest_pkg::*;

  // device window pages and the bias table, D modes only
  localparam line_t DEVICE_PAGE = line_t'(36'h4_0000);
  localparam int unsigned DEVICE_PAGES = 2;
  localparam longint unsigned TABLE_OFFSET = 64'h10_0000;

  logic clk;
  logic rst_n;

  sea_link_tb_if link (
    .clk  (clk),
    .rst_n(rst_n)
  );

  sea_devmem_tb_if bus (
    .clk  (clk),
    .rst_n(rst_n)
  );

  sea_host_env env;
  sea_device_standin device;
  sea_selftest_memory memory;
  sea_devmem_model devmem;
  sea_devmem_driver driver;
  sea_device_dmem dmem;
  sea_home_device home_device;
  sea_devmem_bias_observer bias_observer;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic wait_link_up(int unsigned limit);
    repeat (limit) begin
      @(posedge clk);
      if (env.home.link_up() && device.up) begin
        return;
      end
    end
    sea_tb_report::error("selftest", "link did not come up");
  endtask

  task automatic device_reset(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    wait_link_up(2000);
  endtask

  initial begin
    string mode;
    string fault;
    int unsigned cycles;
    int unsigned seed;
    int unsigned errors_expected;
    line_t pool[$];

    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "random";
    end
    if (!$value$plusargs("fault=%s", fault)) begin
      fault = "none";
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("verbosity=%d", sea_tb_report::verbosity)) begin
      sea_tb_report::verbosity = 0;
    end
    sea_tb_report::test_name = {"host_selftest_", mode};
    if (fault != "none") begin
      sea_tb_report::test_name = {sea_tb_report::test_name, "_", fault};
    end

    memory = new(seed);
    env = new(
        link,
        seed,
        sea_device_standin::BANKS,
        sea_device_standin::BANKS * sea_device_standin::MSHRS_PER_BANK,
        memory
    );
    device = new(link, seed, memory);
    env.home.seed = seed;
    for (int index = 0; index < 12; index++) begin
      pool.push_back(line_t'(42'h1000 + index));
    end
    devmem = new(bus, seed);
    driver = new(bus, seed);
    if (mode == "dmem") begin
      for (int page = 0; page < DEVICE_PAGES; page++) begin
        for (int index = 0; index < 6; index++) begin
          line_t line;
          line = ((DEVICE_PAGE + page) << 6) + line_t'(index * 9);
          pool.push_back(line);
          memory.image[line] = devmem.read_line(devmem_line_t'(line - (DEVICE_PAGE << 6)));
        end
      end
      home_device = env.attach_device(DEVICE_PAGE, DEVICE_PAGE + DEVICE_PAGES, TABLE_OFFSET);
      bias_observer = new(home_device);
      devmem.observers.push_back(bias_observer);
      dmem = new(driver, memory, seed, DEVICE_PAGE, DEVICE_PAGES, TABLE_OFFSET);
      dmem.access_percent = 60;
      device.dmem = dmem;

      // software initializes the table: page 0 in host bias, page 1 in device bias
      devmem.write_word(TABLE_OFFSET, 64'h2);
      home_device.set_table(DEVICE_PAGE, 1'b0);
      home_device.set_table(DEVICE_PAGE + 1, 1'b1);
      dmem.set_bias(0, 1'b0);
      dmem.set_bias(1, 1'b1);
    end
    env.peer.set_pool(pool);
    device.pool = pool;

    // latency and protocol mode
    case (mode)
      "fixed": begin
        device.request_spacing = 2;
        device.op_percent = 5;
        env.peer.issue_percent = 2;
      end
      "race": begin
        env.home.snoop_race_percent = 60;
        env.peer.issue_percent = 3;
      end
      "random", "reset", "dmem": begin
        env.home.fixed_latency = 1'b0;
        env.home.retry_percent = 10;
        env.home.own_grant_e_percent = 30;
        env.home.starve_percent = '{5, 5, 5, 5};
        env.home.beat_shuffle_percent = 30;
        env.home.credit_delay = '{3, 2, 1, 0};
      end
      "stress": begin
        env.home.fixed_latency = 1'b0;
        env.home.retry_percent = 15;
        env.home.own_grant_e_percent = 30;
        env.home.snoop_race_percent = 30;
        env.home.starve_percent = '{20, 20, 20, 20};
        env.home.beat_shuffle_percent = 50;
        env.home.writeback_delay = 30;
        device.credit_return_percent = 30;
        env.peer.issue_percent = 20;
        device.op_percent = 40;
      end
      default: sea_tb_report::error("selftest", {"unknown mode ", mode});
    endcase

    // deliberate faults in the stand-in or the host classes
    errors_expected = fault != "none";
    case (fault)
      "none": begin
      end
      "exceed_credit": begin
        device.fault = STANDIN_EXCEED_CREDIT;
        env.home.starve_percent[D2H_REQ] = 50;
        device.op_percent = 60;
      end
      "early_answer": device.fault = STANDIN_EARLY_ANSWER;
      "slow_answer": device.fault = STANDIN_SLOW_ANSWER;
      "bad_tag": device.fault = STANDIN_BAD_TAG;
      "double_request": device.fault = STANDIN_DOUBLE_REQUEST;
      "peer_over_device": env.home.fault_grant_peer_over_device = 1'b1;
      "withhold_data_credit": env.home.fault_withhold_data_credit = 1'b1;
      "bound5": env.snoop_latency.bound = 5;
      "dmem_early_ack": dmem.fault = DMEM_FAULT_EARLY_ACK;
      "dmem_serve_device_bias": dmem.fault = DMEM_FAULT_SERVE_DEVICE_BIAS;
      "dmem_ack_without_table": dmem.fault = DMEM_FAULT_ACK_WITHOUT_TABLE;
      "dmem_reorder": driver.fault = DRIVER_REORDER;
      "dmem_skip_recall": home_device.fault_skip_recall = 1'b1;
      default: sea_tb_report::error("selftest", {"unknown fault ", fault});
    endcase
    if (errors_expected) begin
      sea_tb_report::max_errors = 100000;
    end

    // reset, link reset, traffic
    rst_n = 1'b0;
    fork
      env.run();
      device.run();
    join_none
    if (mode == "dmem") begin
      devmem.extra_percent = 30;
      devmem.extra_max = 40;
      devmem.ready_percent = '{70, 70, 70};
      driver.bready_percent = 80;
      driver.rready_percent = 80;
      fork
        devmem.run();
        forever begin
          @(posedge clk);
          driver.step();
        end
      join_none
    end
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    wait_link_up(2000);
    if (mode == "reset") begin
      repeat (cycles / 3) @(posedge clk);
      device_reset(5);
      repeat (cycles / 3) @(posedge clk);
      device_reset(1);
      repeat (cycles / 3) @(posedge clk);
    end else begin
      repeat (cycles) @(posedge clk);
    end

    // drain both agents
    device.enabled   = 1'b0;
    env.peer.enabled = 1'b0;
    repeat (20000) begin
      @(posedge clk);
      if (device.idle() && env.home.idle() && env.peer.outstanding() == 0) begin
        break;
      end
    end
    repeat (20) @(posedge clk);
    env.final_report();
    if (mode == "dmem") begin
      foreach (dmem.hosts[index]) begin
      end
      devmem.final_report();
      sea_tb_report::info("selftest", devmem.statistics());
      sea_tb_report::info("selftest", dmem.statistics());
      foreach (pool[index]) begin
        if (home_device.owns(pool[index]) && !memory.is_poisoned(pool[index]) &&
            device.state_of(pool[index]) != MESI_M && env.peer.state_of(pool[index]) != MESI_M) begin
          void'(sea_tb_report::check(
              devmem.read_line(devmem_line_t'(pool[index] - (DEVICE_PAGE << 6))) ==
                  memory.value(pool[index]),
              "selftest",
              $sformatf(
                  "device memory line 0x%0h differs from the expected image", pool[index])
          ));
        end
      end
      void'(sea_tb_report::check(
          home_device.host_reads > 50 && home_device.host_writes > 10,
          "selftest",
          "too few HostRd and HostWr"
      ));
      void'(sea_tb_report::check(
          home_device.bias_grants > 5 && dmem.flips_to_host > 5,
          "selftest",
          $sformatf(
              "too few flips: %0d BiasGrant, %0d to host", home_device.bias_grants, dmem.flips_to_host)
      ));
      void'(sea_tb_report::check(
          dmem.device_loads > 10 && dmem.device_stores > 10,
          "selftest",
          "too few device-bias loads and stores"
      ));
    end
    sea_tb_report::info("selftest", device.statistics());
    sea_tb_report::info("selftest", $sformatf(
                        "memory: %0d loads checked, %0d writebacks checked, %0d lines poisoned",
                        memory.loads_checked,
                        memory.writebacks_checked,
                        memory.poisoned
                        ));

    // what each mode must have exercised
    void'(sea_tb_report::check(device.idle(), "selftest", "device stand-in not idle after drain"));
    void'(sea_tb_report::check(memory.loads_checked > 100, "selftest", "too few loads checked"));
    void'(sea_tb_report::check(env.home.data_grants > 20, "selftest", "too few grants"));
    void'(sea_tb_report::check(env.home.snoops_sent > 10, "selftest", "too few snoops"));
    case (mode)
      "fixed": begin
        void'(sea_tb_report::check(
            env.protocol.grant_latency_min == 160 && env.protocol.grant_latency_max == 160,
            "selftest",
            $sformatf(
                "grant latency %0d to %0d, expected exactly 160",
                env.protocol.grant_latency_min,
                env.protocol.grant_latency_max)
        ));
        void'(sea_tb_report::check(env.home.late_grants == 0, "selftest", "late grants"));
      end
      "race": begin
        void'(sea_tb_report::check(
            env.snoop_latency.held > 10, "selftest", "too few snoops held for a grant"
        ));
        void'(sea_tb_report::check(
            device.held_snoops == env.snoop_latency.held,
            "selftest",
            $sformatf(
                "stand-in held %0d snoops, checker expected %0d",
                device.held_snoops,
                env.snoop_latency.held)
        ));
      end
      "random", "stress": begin
        void'(sea_tb_report::check(
            env.home.retries > 10 && device.retries == env.home.retries,
            "selftest",
            $sformatf(
                "retries: home %0d, device %0d", env.home.retries, device.retries)
        ));
        void'(sea_tb_report::check(
            mode == "stress" || env.home.writebacks_owner > 5, "selftest", "too few writebacks"
        ));
        void'(sea_tb_report::check(
            mode != "stress" || env.home.writebacks_stale != 0,
            "selftest",
            "no writeback from a former owner"
        ));
        void'(sea_tb_report::check(
            mode != "stress" || env.home.race_snoops > 10, "selftest", "too few raced snoops"
        ));
      end
      "reset": begin
        void'(sea_tb_report::check(
            env.home.poisoned_lines != 0,
            "selftest",
            "no device-owned line was poisoned by the link resets"
        ));
        void'(sea_tb_report::check(
            env.home.link_resets == 3 && device.link_resets == 3,
            "selftest",
            $sformatf(
                "link resets: home %0d, device %0d", env.home.link_resets, device.link_resets)
        ));
      end
      default: begin
      end
    endcase

    if (errors_expected) begin
      if (sea_tb_report::errors != 0) begin
        $display("SELFTEST PASSED: fault %s caught with %0d errors", fault, sea_tb_report::errors);
      end else begin
        $display("SELFTEST FAILED: fault %s was not caught", fault);
      end
    end else begin
      sea_tb_report::summary();
    end
    $finish;
  end

endmodule
