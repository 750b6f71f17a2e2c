-I${SEA_ROOT}/dv/tb/host
-I${SEA_ROOT}/dv/tb/host/selftest
-I${SEA_ROOT}/dv/tb/devmem
${SEA_ROOT}/rtl/pkg/sea_pkg.sv
${SEA_ROOT}/dv/tb/sea_tb_report_pkg.sv
${SEA_ROOT}/dv/tb/sea_link_tb_if.sv
${SEA_ROOT}/dv/tb/devmem/sea_devmem_tb_if.sv
${SEA_ROOT}/dv/tb/host/sea_host_tb_pkg.sv
${SEA_ROOT}/dv/tb/devmem/sea_devmem_tb_pkg.sv
${SEA_ROOT}/dv/tb/host/selftest/sea_host_selftest_pkg.sv
${SEA_ROOT}/dv/tb/host/selftest/sea_host_selftest.sv
