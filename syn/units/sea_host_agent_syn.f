rtl/pkg/sea_pkg.sv
-f rtl/common.f
rtl/if/sea_lreq_if.sv
rtl/if/sea_lrsp_if.sv
rtl/if/sea_ldata_if.sv
rtl/if/sea_hostmem_if.sv
rtl/if/sea_snp_if.sv
rtl/if/sea_err_if.sv
-f rtl/host.f
syn/units/sea_host_agent_syn.sv
