rtl/pkg/sea_pkg.sv
-f rtl/common.f
-f rtl/pf.f
syn/units/sea_pf_walker_syn.sv
