rtl/pkg/sea_pkg.sv
rtl/devmem/sea_devmem_pkg.sv
rtl/if/sea_req_if.sv
rtl/if/sea_rsp_if.sv
rtl/if/sea_lreq_if.sv
rtl/if/sea_lrsp_if.sv
rtl/if/sea_ldata_if.sv
rtl/if/sea_hostmem_if.sv
rtl/if/sea_snp_if.sv
rtl/if/sea_bank_ctrl_if.sv
rtl/if/sea_err_if.sv
rtl/if/sea_devmem_bank_if.sv
rtl/if/sea_bias_bank_if.sv
rtl/if/sea_bias_regs_if.sv
rtl/if/sea_bias_devmem_if.sv
-f rtl/common.f
-f rtl/port.f
-f rtl/xbar.f
-f rtl/bank.f
-f rtl/host.f
-f rtl/regs.f
rtl/devmem/sea_devmem_write.sv
rtl/devmem/sea_devmem_read.sv
rtl/devmem/sea_devmem_host.sv
rtl/devmem/sea_devmem.sv
rtl/devmem/sea_bias_cache.sv
rtl/devmem/sea_bias_flip.sv
rtl/devmem/sea_bias.sv
rtl/top/sea_top_err_merge.sv
rtl/top/sea_top.sv
