rtl/pkg/sea_pkg.sv
-f rtl/common.f
rtl/if/sea_req_if.sv
rtl/if/sea_rsp_if.sv
-f rtl/xbar.f
syn/units/sea_xbar_syn.sv
