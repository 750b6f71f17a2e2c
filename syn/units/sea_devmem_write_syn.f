rtl/pkg/sea_pkg.sv
rtl/if/sea_hostmem_if.sv
rtl/if/sea_err_if.sv
rtl/if/sea_bank_op_if.sv
-f rtl/common.f
-f rtl/devmem.f
syn/units/sea_devmem_write_syn.sv
