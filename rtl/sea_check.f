-f rtl/check/common.f
rtl/check/sea_host_agent_checker.sv
rtl/check/sea_regs_checker.sv
rtl/check/sea_maint_checker.sv
rtl/check/sea_maint_ops_checker.sv
rtl/check/sea_maint_arb_checker.sv
rtl/check/sea_regs_binds.sv
rtl/check/sea_host_agent_formal_checker.sv
rtl/check/sea_maint_binds.sv
rtl/check/sea_host_binds.sv
rtl/check/sea_bank_checker.sv
rtl/check/sea_bank_pf_checker.sv
rtl/check/sea_bank_reentry_checker.sv
rtl/check/sea_fill_buf_checker.sv
rtl/check/sea_mshr_bias_checker.sv
rtl/check/sea_mshr_link_checker.sv
rtl/check/sea_mshr_stage_checker.sv
rtl/check/sea_victim_device_checker.sv
rtl/check/sea_wait_buf_formal_checker.sv
rtl/check/sea_bank_binds.sv
rtl/check/sea_port_checker.sv
rtl/check/sea_port_answer_checker.sv
rtl/check/sea_xbar_checker.sv
rtl/check/sea_port_rrob_formal_checker.sv
rtl/check/sea_port_wrob_formal_checker.sv
rtl/check/sea_port_binds.sv
rtl/check/sea_devmem_checker.sv
rtl/check/sea_devmem_read_checker.sv
rtl/check/sea_devmem_host_checker.sv
rtl/check/sea_bias_checker.sv
rtl/check/sea_bias_flip_checker.sv
rtl/check/sea_bias_flip_formal_checker.sv
rtl/check/sea_devmem_binds.sv
rtl/check/sea_bias_held_checker.sv
rtl/check/sea_bank_flip_wait_checker.sv
rtl/check/sea_bias_bank_binds.sv
rtl/check/sea_top_cover.sv
rtl/check/sea_bank_cover.sv
rtl/check/sea_bank_decide_cover.sv
rtl/check/sea_bank_data_cover.sv
rtl/check/sea_fill_buf_cover.sv
rtl/check/sea_mshr_cover.sv
rtl/check/sea_maint_cover.sv
rtl/check/sea_err_log_cover.sv
rtl/check/sea_bias_flip_cover.sv
rtl/check/sea_pf_stride_cover.sv
rtl/check/sea_pf_walk_cover.sv
rtl/check/sea_pf_walker_cover.sv
rtl/check/sea_cover_binds.sv
rtl/check/sea_pf_cover_binds.sv
rtl/check/sea_port_order_formal_checker.sv
rtl/check/sea_mshr_formal_checker.sv
rtl/check/sea_fill_formal_checker.sv
rtl/check/sea_victim_formal_checker.sv
rtl/check/sea_bias_context_formal_checker.sv
rtl/check/sea_formal_binds.sv
