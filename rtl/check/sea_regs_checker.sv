module sea_regs_checker
  import sea_pkg::*;
#(
    parameter int unsigned BANKS = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       apb_psel,
    input logic                       apb_penable,
    input logic                       apb_pwrite,
    input logic    [  APB_ADDR_W-1:0] apb_paddr,
    input logic    [  APB_DATA_W-1:0] apb_pwdata,
    input logic    [APB_DATA_W/8-1:0] apb_pstrb,
    input logic    [  APB_DATA_W-1:0] apb_prdata,
    input logic                       apb_pready,
    input logic                       apb_pslverr,
    input logic                       irq,
    input logic    [             2:0] irq_status,
    input logic    [             2:0] irq_enable,
    input logic                       maint_start,
    input logic                       maint_busy,
    input logic                       maint_done,
    input logic                       maint_refused,
    input logic                       maint_done_flag,
    input logic                       maint_error_flag,
    input logic                       flip_start,
    input logic                       flip_running,
    input logic                       flip_done,
    input logic                       inject_arm,
    input logic    [  BANK_IDX_W-1:0] inject_bank,
    input logic    [       BANKS-1:0] inject_done,
    input window_t                    dev_window,
    input logic    [      PAGE_W-1:0] dev_limit
);

  logic                                        access;
  logic [APB_ADDR_W+APB_DATA_W+APB_DATA_W/8:0] request;
  logic                                        inject_write;
  logic                                        inject_rearm;
  logic                                        inject_rearm_q;

  assign access  = apb_psel && apb_penable;
  assign request = {apb_paddr, apb_pwrite, apb_pwdata, apb_pstrb};

  // master side of the protocol
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(apb_psel) |-> !apb_penable);
  a_access_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable);
  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $stable(request));

  // slave side
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> apb_pready);
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable);
  a_data_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_prdata != '0 |-> apb_psel && apb_penable && !apb_pwrite);
  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(apb_prdata));

  // interrupt registered from the causes
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == ($past(
      irq_status & irq_enable
  ) != '0));
  a_irq_maint :
  assert property (@(posedge clk) disable iff (!rst_n) maint_done |=> irq_status[0]);
  a_irq_flip :
  assert property (@(posedge clk) disable iff (!rst_n) flip_done |=> irq_status[2]);

  // maintenance and flip status
  a_maint_done_flag :
  assert property (@(posedge clk) disable iff (!rst_n) maint_done |=> maint_done_flag);
  a_maint_error_flag :
  assert property (@(posedge clk) disable iff (!rst_n) maint_refused |=> maint_error_flag);
  a_flip_one :
  assert property (@(posedge clk) disable iff (!rst_n) flip_start |-> $past(
      !flip_running
  ) && flip_running);

  // injection: a done clears the arming it applied and never one written since
  assign inject_write = access && apb_pready && apb_pwrite && !apb_pslverr
                     && (apb_paddr == REG_ERR_INJECT);
  assign inject_rearm = inject_write && apb_pstrb[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_rearm_q <= 1'b0;
    end else begin
      inject_rearm_q <= inject_rearm;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_inject
    a_inject_done_armed :
    assert property (@(posedge clk) disable iff (!rst_n) inject_done[b] |-> $past(
        inject_arm && !inject_rearm_q && (32'(inject_bank) == b)
    ));
  end
  a_inject_done_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      (inject_done != '0) && !inject_rearm_q && !inject_rearm |=> !inject_arm);
  a_inject_rearm_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_rearm && apb_pwdata[0] |=> inject_arm);

  // the units' device window ends at the lesser of DEV_LIMIT and DEV_BASE + 2^24
  logic [PAGE_W:0] dev_cap;
  assign dev_cap = {1'b0, dev_window.base} +
      (PAGE_W + 1)'(64'd1 << (DEV_MEM_MAX_BYTES_LOG2 - PAGE_OFF_W));

  a_dev_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_window.limit == (({1'b0, dev_limit} > dev_cap) ? dev_cap[PAGE_W-1:0] : dev_limit));

endmodule
