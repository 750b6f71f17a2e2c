rtl/if/sea_bank_op_if.sv
rtl/if/sea_regs_maint_if.sv
rtl/if/sea_regs_flip_if.sv
rtl/if/sea_regs_pf_if.sv
rtl/regs/sea_err_log.sv
rtl/regs/sea_event_counters.sv
rtl/regs/sea_pf_counters.sv
rtl/regs/sea_maint.sv
rtl/regs/sea_regs.sv
