rtl/xbar/sea_xbar.sv
