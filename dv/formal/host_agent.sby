[tasks]
h_build
d_build

[options]
mode prove

[engines]
abc pdr

[script]
h_build: read_slang -G DEVICE_MEM=0 sea_pkg.sv sea_lreq_if.sv sea_lrsp_if.sv sea_snp_if.sv sea_ldata_if.sv sea_err_if.sv sea_hostmem_if.sv sea_fifo.sv sea_rr_arb.sv sea_credit_counter.sv sea_link_reset.sv sea_host_ingress.sv sea_snoop_buffer.sv sea_host_egress.sv sea_host_data_egress.sv sea_host_err_merge.sv sea_host_agent.sv sea_host_agent_formal_checker.sv sea_host_agent_formal.sv --top sea_host_agent_formal
d_build: read_slang -G DEVICE_MEM=1 sea_pkg.sv sea_lreq_if.sv sea_lrsp_if.sv sea_snp_if.sv sea_ldata_if.sv sea_err_if.sv sea_hostmem_if.sv sea_fifo.sv sea_rr_arb.sv sea_credit_counter.sv sea_link_reset.sv sea_host_ingress.sv sea_snoop_buffer.sv sea_host_egress.sv sea_host_data_egress.sv sea_host_err_merge.sv sea_host_agent.sv sea_host_agent_formal_checker.sv sea_host_agent_formal.sv --top sea_host_agent_formal
prep -top sea_host_agent_formal

[files]
../../rtl/pkg/sea_pkg.sv
../../rtl/if/sea_lreq_if.sv
../../rtl/if/sea_lrsp_if.sv
../../rtl/if/sea_snp_if.sv
../../rtl/if/sea_ldata_if.sv
../../rtl/if/sea_err_if.sv
../../rtl/if/sea_hostmem_if.sv
../../rtl/common/sea_fifo.sv
../../rtl/common/sea_rr_arb.sv
../../rtl/common/sea_credit_counter.sv
../../rtl/host/sea_link_reset.sv
../../rtl/host/sea_host_ingress.sv
../../rtl/host/sea_snoop_buffer.sv
../../rtl/host/sea_host_egress.sv
../../rtl/host/sea_host_data_egress.sv
../../rtl/host/sea_host_err_merge.sv
../../rtl/host/sea_host_agent.sv
../../rtl/check/sea_host_agent_formal_checker.sv
sea_host_agent_formal.sv
