rtl/common/sea_secded_pkg.sv
rtl/common/sea_ram_macro_pkg.sv
rtl/common/sea_fifo.sv
rtl/common/sea_rr_arb.sv
rtl/common/sea_credit_counter.sv
rtl/common/sea_secded_enc.sv
rtl/common/sea_secded_dec.sv
rtl/common/sea_ram_1p_macro.sv
rtl/common/sea_ram_1r1w_macro.sv
rtl/common/sea_ram_1p.sv
rtl/common/sea_ram_1r1w.sv
rtl/common/sea_ram_1r1w_mask.sv
rtl/common/sea_rst_sync.sv
