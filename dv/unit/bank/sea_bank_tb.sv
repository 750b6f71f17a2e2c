module sea_bank_tb;
  import sea_pkg::*;
  import sea_bank_tb_pkg::*;

  parameter int unsigned BANK_INDEX = 0;
  parameter int unsigned CAPACITY = 65536;
  parameter int unsigned WAYS = 4;
  parameter int unsigned BANKS = 1;
  parameter int unsigned MSHRS = 8;

  sea_bank_tb_if tb_if ();
  sea_req_if req ();
  sea_rsp_if rsp ();
  sea_lreq_if lreq ();
  sea_lrsp_if lrsp ();
  sea_snp_if snp ();
  sea_ldata_if snp_data ();
  sea_ldata_if wb_data ();
  sea_bank_ctrl_if ctrl ();
  sea_bank_op_if op ();
  sea_pf_req_if stride_pf ();
  sea_pf_req_if walker_pf ();
  sea_pf_probe_if probe ();
  sea_pf_answer_if answer ();
  sea_train_if train ();
  sea_devmem_bank_if devmem ();
  sea_bias_bank_if bias ();

  // the bench builds the h bank, whose device memory and bias ports are idle
  assign devmem.rd_ready          = 1'b0;
  assign devmem.fill_valid        = 1'b0;
  assign devmem.fill_beat         = 1'b0;
  assign devmem.fill_mshr         = '0;
  assign devmem.fill_poison       = 1'b0;
  assign devmem.fill_data         = '0;
  assign devmem.wr_ready          = 1'b0;
  assign devmem.wr_done           = 1'b0;
  assign devmem.wr_done_victim    = '0;
  assign devmem.wr_done_cancelled = 1'b0;
  assign bias.lookup_ready        = 1'b0;
  assign bias.answer_valid        = 1'b0;
  assign bias.answer_mshr         = '0;
  assign bias.answer_device       = 1'b0;
  assign bias.dev_window          = '0;
  assign bias.mark_valid          = '0;
  assign bias.mark_page           = '0;
  assign bias.pass_home           = '0;

  sea_bank #(
      .BANK_INDEX(BANK_INDEX),
      .CAPACITY  (CAPACITY),
      .WAYS      (WAYS),
      .BANKS     (BANKS),
      .MSHRS     (MSHRS),
      .DEVICE_MEM(0)
  ) dut (
      .clk      (tb_if.clk),
      .rst_n    (tb_if.rst_n),
      .req      (req),
      .rsp      (rsp),
      .lreq     (lreq),
      .lrsp     (lrsp),
      .snp      (snp),
      .snp_data (snp_data),
      .wb_data  (wb_data),
      .ctrl     (ctrl),
      .pf_fields(tb_if.pf_fields),
      .stride_pf(stride_pf),
      .walker_pf(walker_pf),
      .probe    (probe),
      .answer   (answer),
      .train    (train),
      .op       (op),
      .devmem   (devmem),
      .bias     (bias)
  );

  sea_bank_settings settings;
  sea_bank_env env;
  sea_bank_fill_tests tests;
  sea_bank_rule_tests rule_tests;
  sea_bank_reuse_tests reuse_tests;
  sea_bank_tagerr_tests tagerr_tests;
  sea_bank_pf_agent pf_agent;
  sea_bank_pf_tests pf_tests;
  string name;

  initial begin
    tb_if.clk = 1'b0;
    forever #5 tb_if.clk = ~tb_if.clk;
  end

  function automatic void finish_test();
    env.final_checks();
    $display(
        "INFO %0d cycles, %0d responses, %0d link requests, %0d grants and acks, %0d snoop answers",
        env.cycle, env.model.responses, env.home.sent.size(), env.home.delivered.size(),
        env.snooper.answers.size());
    if (sea_bank_log::errors == 0) begin
      $display("RESULT %s PASS", name);
      $finish;
    end else begin
      $display("RESULT %s FAIL (%0d errors)", name, sea_bank_log::errors);
      $fatal(1, "test %s failed", name);
    end
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", name)) begin
      name = "rnd_bank";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    settings = new(BANK_INDEX, CAPACITY, WAYS, BANKS, MSHRS);
    env = new(tb_if, req, rsp, lreq, lrsp, snp, snp_data, wb_data, ctrl, settings);
    env.ops = new(op);
    tests = new(env);
    pf_agent = new(tb_if, stride_pf, walker_pf, probe, answer, train);
    pf_tests = new(env, pf_agent);
    env.model.trace = $test$plusargs("trace");
    // built only for its own tests, so the others keep their random streams
    if (sea_bank_rule_tests::owns(name)) rule_tests = new(env);
    if (sea_bank_reuse_tests::owns(name)) reuse_tests = new(env, pf_agent);
    if (sea_bank_tagerr_tests::owns(name)) tagerr_tests = new(env);
    if (!tests.known(name) && !pf_tests.known(name) && !sea_bank_rule_tests::owns(name)
        && !sea_bank_reuse_tests::owns(name) && !sea_bank_tagerr_tests::owns(name)) begin
      $display("RESULT %s FAIL (no such test)", name);
      $fatal(1, "no test named %s", name);
    end
    $display("INFO test %s seed %0d bank %0d of %0d, %0d bytes, %0d ways, %0d sets, %0d MSHRs",
             name, seed, BANK_INDEX, BANKS, CAPACITY, WAYS, settings.sets, settings.mshrs_per_bank);
    tb_if.rst_n = 1'b0;
    fork
      env.run_ticks();
      pf_agent.run();
    join_none
    repeat (8) @(negedge tb_if.clk);
    #2 tb_if.rst_n = 1'b1;
    fork
      if (tagerr_tests != null) tagerr_tests.run(name);
      else if (rule_tests != null) rule_tests.run(name);
      else if (reuse_tests != null) reuse_tests.run(name);
      else if (pf_tests.known(name)) pf_tests.run(name);
      else tests.run(name);
      begin
        while (!env.stopped) begin
          @(posedge tb_if.clk);
        end
      end
    join_any
    finish_test();
  end
endmodule
