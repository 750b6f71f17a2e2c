rtl/host/sea_link_reset.sv
rtl/host/sea_host_ingress.sv
rtl/host/sea_snoop_buffer.sv
rtl/host/sea_host_egress.sv
rtl/host/sea_host_data_egress.sv
rtl/host/sea_host_err_merge.sv
rtl/host/sea_host_agent.sv
