-f rtl/check/common.f
rtl/check/sea_host_agent_checker.sv
rtl/check/sea_regs_checker.sv
rtl/check/sea_maint_checker.sv
rtl/check/sea_regs_binds.sv
rtl/check/sea_host_binds.sv
rtl/check/sea_bank_checker.sv
rtl/check/sea_bank_pf_checker.sv
rtl/check/sea_bank_binds.sv
rtl/check/sea_port_checker.sv
rtl/check/sea_port_answer_checker.sv
rtl/check/sea_xbar_checker.sv
rtl/check/sea_port_binds.sv
