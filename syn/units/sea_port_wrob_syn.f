rtl/pkg/sea_pkg.sv
rtl/if/sea_req_if.sv
rtl/if/sea_rsp_if.sv
-f rtl/common.f
rtl/pf/sea_pf_pkg.sv
rtl/if/sea_pf_hint_if.sv
-f rtl/port.f
syn/units/sea_port_wrob_syn.sv
