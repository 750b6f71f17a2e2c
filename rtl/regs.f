rtl/regs/sea_err_log.sv
rtl/regs/sea_event_counters.sv
rtl/regs/sea_regs.sv
