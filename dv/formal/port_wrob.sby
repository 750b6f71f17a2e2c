[tasks]
bursts2

[options]
mode prove

[engines]
abc pdr

[script]
bursts2: read_slang -G BURSTS=2 -G STORES=2 sea_pkg.sv sea_ram_macro_pkg.sv sea_port_pkg.sv sea_fifo.sv sea_rr_arb.sv sea_ram_1r1w_mask.sv sea_port_wrob.sv sea_port_wrob_formal_checker.sv sea_port_wrob_formal.sv --top sea_port_wrob_formal
prep -top sea_port_wrob_formal

[files]
../../rtl/pkg/sea_pkg.sv
../../rtl/common/sea_ram_macro_pkg.sv
../../rtl/port/sea_port_pkg.sv
../../rtl/common/sea_fifo.sv
../../rtl/common/sea_rr_arb.sv
../../rtl/common/sea_ram_1r1w_mask.sv
../../rtl/port/sea_port_wrob.sv
../../rtl/check/sea_port_wrob_formal_checker.sv
sea_port_wrob_formal.sv
