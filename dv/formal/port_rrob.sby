[tasks]
slots2
slots3

[options]
mode prove

[engines]
abc pdr

[script]
slots2: read_slang -G SLOTS=2 sea_pkg.sv sea_ram_macro_pkg.sv sea_port_pkg.sv sea_fifo.sv sea_ram_1r1w.sv sea_port_rrob.sv sea_port_rrob_formal_checker.sv sea_port_rrob_formal.sv --top sea_port_rrob_formal
slots3: read_slang -G SLOTS=3 sea_pkg.sv sea_ram_macro_pkg.sv sea_port_pkg.sv sea_fifo.sv sea_ram_1r1w.sv sea_port_rrob.sv sea_port_rrob_formal_checker.sv sea_port_rrob_formal.sv --top sea_port_rrob_formal
prep -top sea_port_rrob_formal

[files]
../../rtl/pkg/sea_pkg.sv
../../rtl/common/sea_ram_macro_pkg.sv
../../rtl/port/sea_port_pkg.sv
../../rtl/common/sea_fifo.sv
../../rtl/common/sea_ram_1r1w.sv
../../rtl/port/sea_port_rrob.sv
../../rtl/check/sea_port_rrob_formal_checker.sv
sea_port_rrob_formal.sv
