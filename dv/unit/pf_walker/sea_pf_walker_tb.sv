module sea_pf_walker_tb;
  import sea_pkg::*;
  import sea_pf_pkg::*;
  import sea_pf_walker_tb_pkg::*;

  parameter int unsigned PORTS = 4;
  parameter int unsigned BANKS = 4;
  parameter int unsigned WALKERS = 4;

  sea_pf_walker_tb_if tb_if ();
  sea_pf_hint_if hint[PORTS] ();
  sea_pf_probe_if probe[BANKS] ();
  sea_pf_answer_if answer[BANKS] ();
  sea_pf_req_if pf[BANKS] ();
  sea_pf_use_if use_if ();
  sea_pf_ctrl_if ctrl ();

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign hint[p].valid = tb_if.hint_valid[p];
    assign hint[p].descriptor = tb_if.hint_descriptor[p];
    assign hint[p].stream = tb_if.hint_stream[p];
    assign tb_if.hint_ready[p] = hint[p].ready;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign tb_if.probe_valid[b] = probe[b].valid;
    assign tb_if.probe[b] = probe[b].probe;
    assign probe[b].ready = tb_if.probe_ready[b];
    assign answer[b].valid = tb_if.answer_valid[b];
    assign answer[b].answer = tb_if.answer[b];
    assign tb_if.answer_ready[b] = answer[b].ready;
    assign tb_if.pf_valid[b] = pf[b].valid;
    assign tb_if.pf_req[b] = pf[b].req;
    assign pf[b].ready = tb_if.pf_ready[b];
  end

  assign use_if.valid  = tb_if.use_valid;
  assign use_if.stream = tb_if.use_stream;
  assign use_if.line   = tb_if.use_line;
  assign ctrl.fields   = tb_if.ctrl;
  assign tb_if.count   = ctrl.count;

  sea_pf_walker #(
      .PORTS  (PORTS),
      .BANKS  (BANKS),
      .WALKERS(WALKERS)
  ) dut (
      .clk   (tb_if.clk),
      .rst_n (tb_if.rst_n),
      .hint  (hint),
      .probe (probe),
      .answer(answer),
      .pf    (pf),
      .use_in(use_if),
      .ctrl  (ctrl)
  );

  initial begin
    tb_if.clk = 1'b0;
    forever #5 tb_if.clk = ~tb_if.clk;
  end

  initial begin
    sea_walker_env env;
    string name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // tests against the independent model
    if (name.substr(0, 5) == "indep_") begin
      sea_pf_walker_ref_pkg::sea_walker_check check;
      check = new(tb_if, PORTS, BANKS, WALKERS);
      $display("INFO test %s seed %0d ports %0d banks %0d walkers %0d", name, seed, PORTS, BANKS,
               WALKERS);
      check.run(name);
      if (check.errors == 0 && check.checks > 0) begin
        $display("RESULT %s PASS (%0d checks)", name, check.checks);
        $finish;
      end else begin
        $display("RESULT %s FAIL (%0d errors, %0d checks)", name, check.errors, check.checks);
        $fatal(1, "test %s failed", name);
      end
    end else begin
      env = new(tb_if, PORTS, BANKS, WALKERS);
      $display("INFO test %s seed %0d ports %0d banks %0d walkers %0d", name, seed, PORTS, BANKS,
               WALKERS);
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
