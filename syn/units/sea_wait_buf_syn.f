rtl/pkg/sea_pkg.sv
rtl/devmem/sea_devmem_pkg.sv
rtl/if/sea_req_if.sv
rtl/if/sea_rsp_if.sv
rtl/if/sea_lreq_if.sv
rtl/if/sea_lrsp_if.sv
rtl/if/sea_ldata_if.sv
rtl/if/sea_snp_if.sv
rtl/if/sea_bank_ctrl_if.sv
rtl/if/sea_bank_op_if.sv
rtl/if/sea_devmem_bank_if.sv
rtl/if/sea_bias_bank_if.sv
-f rtl/common.f
rtl/pf/sea_pf_pkg.sv
rtl/if/sea_train_if.sv
rtl/if/sea_pf_req_if.sv
rtl/if/sea_pf_probe_if.sv
rtl/if/sea_pf_answer_if.sv
-f rtl/bank.f
syn/units/sea_wait_buf_syn.sv
