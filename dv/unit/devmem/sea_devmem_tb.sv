module sea_devmem_tb;
  import sea_pkg::*;
  import sea_devmem_pkg::*;
  import sea_devmem_tb_pkg::*;

  parameter int unsigned BANKS = 4;
  parameter int unsigned SEED = 1;

  sea_devmem_tb_if tb ();
  sea_devmem_bank_if dev_if[BANKS] ();
  sea_bank_op_if op_if[BANKS] ();
  sea_bias_bank_if lookup_if[BANKS] ();
  sea_hostmem_if host_if ();
  sea_bias_devmem_if link_if ();
  sea_bias_regs_if regs_if ();
  sea_err_if dev_err ();
  sea_err_if bias_err ();

  virtual sea_devmem_bank_if dev_vif[];
  virtual sea_bank_op_if op_vif[];
  virtual sea_bias_bank_if lookup_vif[];

  initial begin
    tb.clk = 0;
    forever #5 tb.clk = !tb.clk;
  end

  sea_devmem #(
      .BANKS(BANKS)
  ) u_devmem (
      .clk          (tb.clk),
      .rst_n        (tb.rst_n),
      .bank         (dev_if),
      .host         (host_if),
      .bias         (link_if),
      .regs         (regs_if),
      .errors       (dev_err),
      .m_axi_awvalid(tb.awvalid),
      .m_axi_awready(tb.awready),
      .m_axi_awid   (tb.awid),
      .m_axi_awaddr (tb.awaddr),
      .m_axi_awlen  (tb.awlen),
      .m_axi_awsize (tb.awsize),
      .m_axi_awburst(tb.awburst),
      .m_axi_wvalid (tb.wvalid),
      .m_axi_wready (tb.wready),
      .m_axi_wdata  (tb.wdata),
      .m_axi_wstrb  (tb.wstrb),
      .m_axi_wlast  (tb.wlast),
      .m_axi_wuser  (tb.wuser),
      .m_axi_bvalid (tb.bvalid),
      .m_axi_bready (tb.bready),
      .m_axi_bid    (tb.bid),
      .m_axi_bresp  (tb.bresp),
      .m_axi_arvalid(tb.arvalid),
      .m_axi_arready(tb.arready),
      .m_axi_arid   (tb.arid),
      .m_axi_araddr (tb.araddr),
      .m_axi_arlen  (tb.arlen),
      .m_axi_arsize (tb.arsize),
      .m_axi_arburst(tb.arburst),
      .m_axi_rvalid (tb.rvalid),
      .m_axi_rready (tb.rready),
      .m_axi_rid    (tb.rid),
      .m_axi_rdata  (tb.rdata),
      .m_axi_rresp  (tb.rresp),
      .m_axi_rlast  (tb.rlast),
      .m_axi_ruser  (tb.ruser)
  );

  sea_bias #(
      .BANKS(BANKS)
  ) u_bias (
      .clk   (tb.clk),
      .rst_n (tb.rst_n),
      .lookup(lookup_if),
      .ops   (op_if),
      .devmem(link_if),
      .regs  (regs_if),
      .errors(bias_err)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_vif
    initial begin
      #0;
      dev_vif[b] = dev_if[b];
      op_vif[b] = op_if[b];
      lookup_vif[b] = lookup_if[b];
    end
  end

  initial begin
    sea_devmem_env env;
    string names[$];
    int unsigned seed;
    string only;
    seed = SEED;
    only = "";
    dev_vif = new[BANKS];
    op_vif = new[BANKS];
    lookup_vif = new[BANKS];
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", only));
    void'($urandom(seed));
    tb.rst_n = 0;
    #1;
    #1;
    env = new(BANKS, tb, regs_if, dev_err, bias_err, host_if);
    for (int b = 0; b < BANKS; b++) env.add_bank(b, dev_vif[b], op_vif[b], lookup_vif[b]);
    env.run();
    names = '{
        "host_read_write",
        "raw_waw_reorder",
        "host_write_behind_victim",
        "victim_cancel",
        "flip_to_host",
        "host_flip_parking",
        "flip_to_device",
        "flip_same_bias",
        "host_read_same_bias_flip",
        "flip_refused",
        "table_miss",
        "table_error",
        "failed_pages_full",
        "master_errors",
        "outside_window",
        "random",
        "reset_mid_traffic",
        "flip_time",
        "flip_contexts",
        "host_write_poison",
        "host_flip_order"
    };
    foreach (names[i]) begin
      if (only == "" || only == names[i]) env.run_one(names[i]);
    end
    $display("devmem: %0d passed, %0d failed", env.passed, env.failed);
    $finish;
  end

endmodule
