rtl/pkg/sea_pkg.sv
-f rtl/common.f
rtl/if/sea_bank_ctrl_if.sv
rtl/if/sea_err_if.sv
-f rtl/regs.f
syn/units/sea_regs_syn.sv
