module sea_regs_tb
  import sea_pkg::*;
  import sea_tb_report_pkg::*;
  import sea_regs_tb_pkg::*;
#(
    parameter int unsigned CAPACITY   = 512 * 1024,
    parameter int unsigned WAYS       = 8,
    parameter int unsigned BANKS      = 4,
    parameter bit          DEVICE_MEM = 1'b0
);

  localparam int unsigned PORTS = 4;
  localparam int unsigned MSHRS = 96;
  localparam int unsigned STRIDE_ENGINES = 16;
  localparam int unsigned WALKERS = 4;

  logic clk = 1'b0;
  always #1 clk = !clk;

  sea_regs_tb_if tb (.clk(clk));
  sea_apb_tb_if apb (.clk(clk));
  sea_bank_ctrl_if bank_ctrl[BANKS] ();
  sea_err_if agent_err ();
  sea_regs_maint_if maint ();
  sea_regs_flip_if flip ();
  sea_regs_pf_if #(.BANKS(BANKS)) pf ();
  sea_bank_op_if bank_op[BANKS] ();

  window_t host_window;
  window_t dev_window;

  // stand-ins for the units around the registers
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_ctrl[b].err_valid  = tb.err_valid[b];
    assign bank_ctrl[b].err        = tb.err;
    assign bank_ctrl[b].err_lost   = 1'b0;
    assign bank_ctrl[b].events     = tb.events[b];
    assign bank_ctrl[b].sweep_done = tb.sweep_done;
    assign bank_ctrl[b].sweep_set  = '0;
  end

  // a bank applies an armed injection to the first array write while armed, once per arm, and
  // reports it a cycle later
  for (genvar b = 0; b < BANKS; b++) begin : g_inject
    logic taken;
    logic apply;
    logic done;

    assign apply = bank_ctrl[b].inj.arm && !taken && tb.inj_write[b];
    assign bank_ctrl[b].inj_done = done;

    always_ff @(posedge clk) begin
      if (!tb.rst_n) begin
        taken           <= 1'b0;
        done            <= 1'b0;
        tb.inj_count[b] <= '0;
      end else begin
        done <= apply;
        if (apply) taken <= 1'b1;
        else if (!bank_ctrl[b].inj.arm) taken <= 1'b0;
        if (apply) tb.inj_count[b] <= tb.inj_count[b] + 1'b1;
      end
      if (apply) tb.inj_word[b] <= bank_ctrl[b].inj.word;
    end
  end

  assign agent_err.valid      = 1'b0;
  assign agent_err.err        = '0;
  assign agent_err.lost       = 1'b0;

  assign flip.busy            = tb.flip_busy;
  assign flip.done            = tb.flip_done;
  assign flip.failed          = 1'b0;
  assign tb.flip_start        = flip.start;
  assign tb.flip_target       = flip.target;
  assign tb.flip_page         = flip.page;
  assign tb.flip_bias_base    = flip.bias_base;
  assign tb.flip_config_write = flip.config_write;

  assign tb.pf_stride_enable  = pf.stride_enable;
  assign tb.pf_walk_enable    = pf.walk_enable;
  assign tb.pf_reserve        = pf.reserve;
  assign tb.pf_walk_timeout   = pf.walk_timeout;
  assign tb.pf_distance_max   = pf.distance_max;
  assign tb.pf_affinity       = pf.affinity;
  assign pf.latency           = tb.pf_latency;
  assign pf.issued            = tb.pf_issued[BANKS-1:0];
  assign pf.used              = tb.pf_used[BANKS-1:0];
  assign pf.late              = tb.pf_late[BANKS-1:0];
  assign pf.unused            = tb.pf_unused[BANKS-1:0];
  assign pf.demand_miss       = tb.pf_demand_miss[BANKS-1:0];
  assign pf.hidden            = tb.pf_hidden[BANKS-1:0];
  for (genvar s = 0; s < BANKS + 2; s++) begin : g_dropped
    assign pf.dropped[s] = 4'(tb.pf_dropped[s]);
  end

  sea_regs #(
      .CAPACITY      (CAPACITY),
      .WAYS          (WAYS),
      .BANKS         (BANKS),
      .PORTS         (PORTS),
      .MSHRS         (MSHRS),
      .STRIDE_ENGINES(STRIDE_ENGINES),
      .WALKERS       (WALKERS),
      .DEVICE_MEM    (DEVICE_MEM)
  ) u_regs (
      .clk        (clk),
      .rst_n      (tb.rst_n),
      .apb_psel   (apb.psel),
      .apb_penable(apb.penable),
      .apb_pwrite (apb.pwrite),
      .apb_paddr  (apb.paddr),
      .apb_pwdata (apb.pwdata),
      .apb_pstrb  (apb.pstrb),
      .apb_prdata (apb.prdata),
      .apb_pready (apb.pready),
      .apb_pslverr(apb.pslverr),
      .irq        (apb.irq),
      .sweep_done (tb.sweep_done),
      .link_up    (tb.link_up),
      .host_window(host_window),
      .dev_window (dev_window),
      .bank_ctrl  (bank_ctrl),
      .agent_err  (agent_err),
      .maint      (maint),
      .flip       (flip),
      .pf         (pf)
  );

  sea_maint #(
      .CAPACITY(CAPACITY),
      .WAYS    (WAYS),
      .BANKS   (BANKS)
  ) u_maint (
      .clk    (clk),
      .rst_n  (tb.rst_n),
      .regs   (maint),
      .bank_op(bank_op)
  );

  // per-bank stand-ins reach their interface through a virtual handle
  virtual sea_bank_op_if bank_vif[BANKS];
  for (genvar b = 0; b < BANKS; b++) begin : g_vif
    initial bank_vif[b] = bank_op[b];
  end

  always @(posedge clk) sea_tb_report::cycle++;

  initial begin
    sea_regs_env env;
    string tests;
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("TESTS=%s", tests)) tests = "all";
    #0;
    env = new(tb, apb, CAPACITY, WAYS, BANKS, DEVICE_MEM, PORTS, MSHRS, STRIDE_ENGINES, WALKERS);
    for (int b = 0; b < BANKS; b++) begin
      env.add_bank(bank_vif[b]);
    end
    env.run(tests);
    $finish;
  end

endmodule
