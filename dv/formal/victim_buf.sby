[tasks]
h_build
d_build

[options]
mode prove

[engines]
abc pdr

[script]
h_build: read_slang -G DEVICE_MEM=0 sea_pkg.sv sea_ram_macro_pkg.sv sea_bank_pkg.sv sea_ram_1r1w.sv sea_fifo.sv sea_victim_buf.sv sea_victim_formal_checker.sv sea_victim_formal.sv --top sea_victim_formal
d_build: read_slang -G DEVICE_MEM=1 sea_pkg.sv sea_ram_macro_pkg.sv sea_bank_pkg.sv sea_ram_1r1w.sv sea_fifo.sv sea_victim_buf.sv sea_victim_formal_checker.sv sea_victim_formal.sv --top sea_victim_formal
prep -top sea_victim_formal
memory_map
opt_clean

[files]
../../rtl/pkg/sea_pkg.sv
../../rtl/common/sea_ram_macro_pkg.sv
../../rtl/bank/sea_bank_pkg.sv
../../rtl/common/sea_ram_1r1w.sv
../../rtl/common/sea_fifo.sv
../../rtl/bank/sea_victim_buf.sv
../../rtl/check/sea_victim_formal_checker.sv
sea_victim_formal.sv
