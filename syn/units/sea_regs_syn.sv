module sea_regs_syn
  import sea_pkg::*;
#(
    parameter  int unsigned CAPACITY       = 512 * 1024,
    parameter  int unsigned WAYS           = 8,
    parameter  int unsigned BANKS          = 4,
    parameter  int unsigned PORTS          = 4,
    parameter  int unsigned MSHRS          = 96,
    parameter  int unsigned STRIDE_ENGINES = 16,
    parameter  int unsigned WALKERS        = 4,
    parameter  bit          DEVICE_MEM     = 1'b0,
    localparam int unsigned RESERVE_W      = 8,
    localparam int unsigned TIMEOUT_W      = 8,
    localparam int unsigned DISTANCE_W     = 6,
    localparam int unsigned AFFINITY_W     = 8,
    localparam int unsigned LATENCY_W      = 16,
    localparam int unsigned DROP_W         = 4,
    localparam int unsigned BIAS_BASE_W    = ADDR_W - 3
) (
    input logic clk,
    input logic rst_n,

    // apb4
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    output logic irq,

    input  logic    sweep_done,
    input  logic    link_up,
    output window_t host_window,
    output window_t dev_window,

    // banks, injection and reports
    output inj_cfg_t     [BANKS-1:0]                bank_inj,
    input  logic         [BANKS-1:0]                bank_inj_done,
    input  logic         [BANKS-1:0]                bank_err_valid,
    input  err_report_t  [BANKS-1:0]                bank_err,
    input  logic         [BANKS-1:0]                bank_err_lost,
    input  bank_events_t [BANKS-1:0]                bank_events,
    input  logic         [BANKS-1:0]                bank_sweep_done,
    input  logic         [BANKS-1:0][SET_IDX_W-1:0] bank_sweep_set,

    // link errors
    input logic        agent_err_valid,
    input err_report_t agent_err,

    // banks, line operations of the maintenance sequencer
    output logic     [BANKS-1:0] op_valid,
    output line_op_t [BANKS-1:0] op,
    input  logic     [BANKS-1:0] op_ready,
    input  logic     [BANKS-1:0] op_done,
    input  op_src_e  [BANKS-1:0] op_done_source,
    input  logic     [BANKS-1:0] op_done_error,

    // bias unit
    output logic                   flip_start,
    output logic                   flip_target,
    output logic [     PAGE_W-1:0] flip_page,
    output logic [BIAS_BASE_W-1:0] flip_bias_base,
    output logic                   flip_config_write,
    input  logic                   flip_busy,
    input  logic                   flip_done,

    // prefetch units
    output logic                                 pf_stride_enable,
    output logic                                 pf_walk_enable,
    output logic [ RESERVE_W-1:0]                pf_reserve,
    output logic [ TIMEOUT_W-1:0]                pf_walk_timeout,
    output logic [DISTANCE_W-1:0]                pf_distance_max,
    output logic [AFFINITY_W-1:0]                pf_affinity,
    input  logic [ LATENCY_W-1:0]                pf_latency,
    input  logic [     BANKS-1:0]                pf_issued,
    input  logic [     BANKS-1:0]                pf_used,
    input  logic [     BANKS-1:0]                pf_late,
    input  logic [     BANKS-1:0]                pf_unused,
    input  logic [     BANKS-1:0]                pf_demand_miss,
    input  logic [     BANKS+1:0][   DROP_W-1:0] pf_dropped,
    input  logic [     BANKS-1:0][LATENCY_W-1:0] pf_hidden
);

  logic rst_n_delayed;
  logic rst_n_sync;
  logic regs_pready;

  sea_bank_ctrl_if bank_ctrl[BANKS] ();
  sea_err_if agent_errors ();
  sea_regs_maint_if regs_maint ();
  sea_regs_flip_if regs_flip ();
  sea_regs_pf_if #(.BANKS(BANKS)) regs_pf ();
  sea_bank_op_if bank_op[BANKS] ();

  // reset as the top level synchronizes it
  sea_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_delayed)
  );

  assign rst_n_sync = rst_n & rst_n_delayed;

  // bank groups
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_inj[b]             = bank_ctrl[b].inj;
    assign bank_ctrl[b].inj_done   = bank_inj_done[b];
    assign bank_ctrl[b].err_valid  = bank_err_valid[b];
    assign bank_ctrl[b].err        = bank_err[b];
    assign bank_ctrl[b].err_lost   = bank_err_lost[b];
    assign bank_ctrl[b].events     = bank_events[b];
    assign bank_ctrl[b].sweep_done = bank_sweep_done[b];
    assign bank_ctrl[b].sweep_set  = bank_sweep_set[b];
    assign op_valid[b]             = bank_op[b].valid;
    assign op[b]                   = bank_op[b].op;
    assign bank_op[b].ready        = op_ready[b];
    assign bank_op[b].done         = op_done[b];
    assign bank_op[b].done_source  = op_done_source[b];
    assign bank_op[b].done_error   = op_done_error[b];
    assign regs_pf.issued[b]       = pf_issued[b];
    assign regs_pf.used[b]         = pf_used[b];
    assign regs_pf.late[b]         = pf_late[b];
    assign regs_pf.unused[b]       = pf_unused[b];
    assign regs_pf.demand_miss[b]  = pf_demand_miss[b];
    assign regs_pf.hidden[b]       = pf_hidden[b];
  end

  assign agent_errors.valid = agent_err_valid;
  assign agent_errors.err   = agent_err;

  assign flip_start         = regs_flip.start;
  assign flip_target        = regs_flip.target;
  assign flip_page          = regs_flip.page;
  assign flip_bias_base     = regs_flip.bias_base;
  assign flip_config_write  = regs_flip.config_write;
  assign regs_flip.busy     = flip_busy;
  assign regs_flip.done     = flip_done;

  assign pf_stride_enable   = regs_pf.stride_enable;
  assign pf_walk_enable     = regs_pf.walk_enable;
  assign pf_reserve         = regs_pf.reserve;
  assign pf_walk_timeout    = regs_pf.walk_timeout;
  assign pf_distance_max    = regs_pf.distance_max;
  assign pf_affinity        = regs_pf.affinity;
  assign regs_pf.latency    = pf_latency;
  assign regs_pf.dropped    = pf_dropped;

  sea_maint #(
      .CAPACITY(CAPACITY),
      .WAYS    (WAYS),
      .BANKS   (BANKS)
  ) u_maint (
      .clk    (clk),
      .rst_n  (rst_n_sync),
      .regs   (regs_maint),
      .bank_op(bank_op)
  );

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
      .rst_n      (rst_n_sync),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_prdata (apb_prdata),
      .apb_pready (regs_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .sweep_done (sweep_done),
      .link_up    (link_up),
      .host_window(host_window),
      .dev_window (dev_window),
      .bank_ctrl  (bank_ctrl),
      .agent_err  (agent_errors),
      .maint      (regs_maint),
      .flip       (regs_flip),
      .pf         (regs_pf)
  );

  // pready gated as at the top level
  assign apb_pready = regs_pready && rst_n;

endmodule
