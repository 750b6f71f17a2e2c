module sea_devmem_selftest;
  import sea_pkg::*;
  import sea_tb_report_pkg::*;
  import sea_host_tb_pkg::*;
  import sea_devmem_tb_pkg::*;
  import sea_devmem_selftest_pkg::*;

  localparam int unsigned LATENCY = 40;

  logic clk;
  logic rst_n;

  sea_devmem_tb_if bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sea_devmem_model   model;
  sea_devmem_driver  driver;
  sea_devmem_traffic traffic;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic drain(int unsigned limit);
    traffic.enabled = 1'b0;
    repeat (limit) begin
      @(posedge clk);
      if (driver.idle() && model.idle()) begin
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  initial begin
    string mode;
    string fault;
    int unsigned cycles;
    int unsigned seed;
    bit errors_expected;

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
    sea_tb_report::test_name = {"devmem_selftest_", mode};
    if (fault != "none") begin
      sea_tb_report::test_name = {sea_tb_report::test_name, "_", fault};
    end

    model   = new(bus, seed);
    driver  = new(bus, seed);
    traffic = new(driver, model, seed);

    case (mode)
      "fixed": begin
        traffic.issue_percent = 10;
      end
      "random", "reset": begin
        model.extra_percent = 30;
        model.extra_max = 60;
        model.ready_percent = '{70, 60, 75};
        driver.bready_percent = 70;
        driver.rready_percent = 60;
      end
      "errors": begin
        model.extra_percent = 20;
        model.extra_max = 20;
        model.ready_percent = '{80, 80, 80};
        traffic.setup_injections();
      end
      default: sea_tb_report::error("selftest", {"unknown mode ", mode});
    endcase

    errors_expected = fault != "none";
    case (fault)
      "none": begin
      end
      "reorder": driver.fault = DRIVER_REORDER;
      "bad_size": driver.fault = DRIVER_BAD_SIZE;
      "unaligned": driver.fault = DRIVER_UNALIGNED;
      "no_wlast": driver.fault = DRIVER_NO_WLAST;
      "unstable": driver.fault = DRIVER_UNSTABLE;
      "unexplained_partial": traffic.fault_unexplained = 1'b1;
      "same_id_reorder": model.fault_same_id_reorder = 1'b1;
      "short_latency": model.read_latency = 39;
      default: sea_tb_report::error("selftest", {"unknown fault ", fault});
    endcase
    if (errors_expected) begin
      sea_tb_report::max_errors = 100000;
    end

    rst_n = 1'b0;
    fork
      model.run();
      forever begin
        @(posedge clk);
        sea_tb_report::cycle++;
        traffic.step();
        driver.step();
      end
    join_none
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (mode == "reset") begin
      repeat (cycles / 2) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      traffic.resynchronize();
      rst_n <= 1'b1;
      repeat (cycles / 2) @(posedge clk);
    end else begin
      repeat (cycles) @(posedge clk);
    end
    drain(5000);

    model.final_report();
    traffic.final_check();
    sea_tb_report::info("selftest", model.statistics());
    sea_tb_report::info("selftest", $sformatf(
                        "traffic: %0d reads checked, %0d writes, %0d error responses, %0d poisoned reads, read latency %0d to %0d, write latency %0d to %0d",
                        traffic.reads_checked,
                        traffic.writes_done,
                        traffic.error_responses,
                        traffic.poisoned_reads,
                        traffic.read_latency_min,
                        traffic.read_latency_max,
                        traffic.write_latency_min,
                        traffic.write_latency_max
                        ));

    // what each mode must have exercised
    void'(sea_tb_report::check(traffic.reads_checked > 500, "selftest", "too few reads checked"));
    void'(sea_tb_report::check(traffic.writes_done > 500, "selftest", "too few writes"));
    void'(sea_tb_report::check(model.partial_writes > 50, "selftest", "too few partial writes"));
    void'(sea_tb_report::check(
        traffic.read_latency_min >= LATENCY && traffic.write_latency_min >= LATENCY,
        "selftest",
        "a response came before its latency"
    ));
    case (mode)
      "fixed": begin
        void'(sea_tb_report::check(
            traffic.read_latency_min == LATENCY && traffic.write_latency_min == LATENCY,
            "selftest",
            $sformatf(
                "shortest latencies read %0d write %0d, expected exactly %0d",
                traffic.read_latency_min,
                traffic.write_latency_min,
                LATENCY)
        ));
      end
      "random", "reset": begin
        void'(sea_tb_report::check(
            model.overtakes > 100, "selftest", "too few responses overtook an older transfer"
        ));
        void'(sea_tb_report::check(
            model.poisoned_writes > 10 && traffic.poisoned_reads > 10,
            "selftest",
            "too few poisoned writes and reads"
        ));
        void'(sea_tb_report::check(
            traffic.read_latency_max > 100, "selftest", "no extra delay was seen"
        ));
      end
      "errors": begin
        void'(sea_tb_report::check(traffic.error_responses > 20, "selftest",
                                   "too few injected error responses"));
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
