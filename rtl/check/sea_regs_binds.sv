bind sea_regs sea_regs_checker #(
    .BANKS(BANKS)
) u_regs_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pwrite      (apb_pwrite),
    .apb_paddr       (apb_paddr),
    .apb_pwdata      (apb_pwdata),
    .apb_pstrb       (apb_pstrb),
    .apb_prdata      (apb_prdata),
    .apb_pready      (apb_pready),
    .apb_pslverr     (apb_pslverr),
    .irq             (irq),
    .irq_status      (irq_status),
    .irq_enable      (irq_enable),
    .maint_start     (maint.write && (maint.offset == '0) && maint.data[31]),
    .maint_busy      (maint.busy),
    .maint_done      (maint.done),
    .maint_refused   (maint.refused),
    .maint_done_flag (maint_done),
    .maint_error_flag(maint_error),
    .flip_start      (flip.start),
    .flip_running    (flip_running),
    .flip_done       (flip.done && DEVICE_MEM),
    .inject_arm      (inject.arm),
    .inject_bank     (inject.bank),
    .inject_done     (inject_done),
    .dev_window      (dev_window),
    .dev_limit       (dev_limit)
);

bind sea_maint sea_maint_checker #(
    .BANKS(BANKS)
) u_maint_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (go),
    .by_setway (go_setway),
    .lines     (cmd_lines),
    .accept    (accept),
    .busy      (busy),
    .done      (regs.done),
    .refused   (regs.refused),
    .slot_valid(slot_valid),
    .slot_taken(slot_taken),
    .done_pulse(done_pulse),
    .slot_line (next_line)
);
