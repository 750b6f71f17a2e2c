module sea_pf_stride_tb;
  import sea_pkg::*;
  import sea_pf_pkg::*;
  import sea_pf_stride_tb_pkg::*;

  parameter int unsigned BANKS = 4;
  parameter int unsigned ENGINES = 16;

  sea_pf_stride_tb_if tb_if ();
  sea_train_if train[BANKS] ();
  sea_pf_req_if pf[BANKS] ();
  sea_pf_use_if use_if ();
  sea_pf_ctrl_if ctrl ();

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign train[b].valid = tb_if.train_valid[b];
    assign train[b].train = tb_if.train[b];
    assign train[b].issued = tb_if.issued[b];
    assign train[b].hidden_valid = tb_if.hidden_valid[b];
    assign train[b].hidden_cycles = tb_if.hidden_cycles[b];
    assign train[b].latency_valid = tb_if.latency_valid[b];
    assign train[b].latency_cycles = tb_if.latency_cycles[b];
    assign tb_if.pf_valid[b] = pf[b].valid;
    assign tb_if.pf_req[b] = pf[b].req;
    assign pf[b].ready = tb_if.pf_ready[b];
  end

  assign tb_if.use_valid = use_if.valid;
  assign tb_if.use_stream = use_if.stream;
  assign tb_if.use_line = use_if.line;
  assign ctrl.fields = tb_if.ctrl;
  assign tb_if.count = ctrl.count;
  assign tb_if.latency = ctrl.latency;

  sea_pf_stride #(
      .BANKS         (BANKS),
      .STRIDE_ENGINES(ENGINES)
  ) dut (
      .clk    (tb_if.clk),
      .rst_n  (tb_if.rst_n),
      .train  (train),
      .pf     (pf),
      .use_out(use_if),
      .ctrl   (ctrl)
  );

  // engine table, read for comparison with the model
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign tb_if.engine_state[e] = dut.engine[e].state;
    assign tb_if.engine_stream[e] = dut.engine[e].stream;
    assign tb_if.engine_stride[e] = dut.engine[e].stride;
    assign tb_if.engine_predicted[e] = dut.engine[e].predicted;
  end
  assign tb_if.timestamp = dut.timestamp;

  initial begin
    tb_if.clk = 1'b0;
    forever #5 tb_if.clk = ~tb_if.clk;
  end

  initial begin
    sea_stride_env env;
    string name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // tests against the independent model
    if (name.substr(0, 5) == "indep_") begin
      sea_pf_stride_ref_pkg::sea_stride_check check;
      check = new(tb_if, BANKS, ENGINES);
      $display("INFO test %s seed %0d banks %0d engines %0d", name, seed, BANKS, ENGINES);
      check.run(name);
      if (check.errors == 0 && check.checks > 0) begin
        $display("RESULT %s PASS (%0d checks)", name, check.checks);
        $finish;
      end else begin
        $display("RESULT %s FAIL (%0d errors, %0d checks)", name, check.errors, check.checks);
        $fatal(1, "test %s failed", name);
      end
    end else begin
      env = new(tb_if, BANKS, ENGINES);
      $display("INFO test %s seed %0d banks %0d engines %0d", name, seed, BANKS, ENGINES);
      env.run(name);
      if (env.errors == 0 && env.checks > 0) begin
        $display("RESULT %s PASS (%0d checks)", name, env.checks);
        $finish;
      end else begin
        $display("RESULT %s FAIL (%0d errors, %0d checks)", name, env.errors, env.checks);
        $fatal(1, "test %s failed", name);
      end
    end
  end

  initial begin
    #50ms;
    $display("RESULT timeout FAIL");
    $fatal(1, "time-out");
  end

endmodule
