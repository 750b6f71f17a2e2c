module sea_regs_lint_top
  import sea_pkg::*;
#(
    parameter int unsigned CAPACITY   = 512 * 1024,
    parameter int unsigned WAYS       = 8,
    parameter int unsigned BANKS      = 4,
    parameter bit          DEVICE_MEM = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       apb_psel,
    input  logic                       apb_penable,
    input  logic                       apb_pwrite,
    input  logic    [  APB_ADDR_W-1:0] apb_paddr,
    input  logic    [  APB_DATA_W-1:0] apb_pwdata,
    input  logic    [APB_DATA_W/8-1:0] apb_pstrb,
    output logic    [  APB_DATA_W-1:0] apb_prdata,
    output logic                       apb_pready,
    output logic                       apb_pslverr,
    output logic                       irq,
    input  logic                       sweep_done,
    input  logic                       link_up,
    output window_t                    host_window,
    output window_t                    dev_window
);

  sea_bank_ctrl_if bank_ctrl[BANKS] ();
  sea_err_if agent_err ();
  sea_regs_maint_if maint ();
  sea_regs_flip_if flip ();
  sea_regs_pf_if #(.BANKS(BANKS)) pf ();
  sea_bank_op_if bank_op[BANKS] ();

  sea_regs #(
      .CAPACITY  (CAPACITY),
      .WAYS      (WAYS),
      .BANKS     (BANKS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .sweep_done (sweep_done),
      .link_up    (link_up),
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
      .rst_n  (rst_n),
      .regs   (maint),
      .bank_op(bank_op)
  );

endmodule
