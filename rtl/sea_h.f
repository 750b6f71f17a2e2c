rtl/pkg/sea_pkg.sv
rtl/if/sea_req_if.sv
rtl/if/sea_rsp_if.sv
rtl/if/sea_lreq_if.sv
rtl/if/sea_lrsp_if.sv
rtl/if/sea_ldata_if.sv
rtl/if/sea_hostmem_if.sv
rtl/if/sea_snp_if.sv
rtl/if/sea_bank_ctrl_if.sv
rtl/if/sea_err_if.sv
-f rtl/common.f
-f rtl/port.f
-f rtl/xbar.f
-f rtl/pf.f
-f rtl/bank.f
-f rtl/host.f
-f rtl/regs.f
rtl/top/sea_top.sv
