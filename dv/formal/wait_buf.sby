[tasks]
waits4

[options]
mode prove

[engines]
abc pdr

[script]
waits4: read_slang -G WAITS=4 -G OWNERS=2 sea_pkg.sv sea_ram_macro_pkg.sv sea_bank_pkg.sv sea_ram_1r1w.sv sea_wait_buf.sv sea_wait_buf_formal_checker.sv sea_wait_buf_formal.sv --top sea_wait_buf_formal
prep -top sea_wait_buf_formal

[files]
../../rtl/pkg/sea_pkg.sv
../../rtl/common/sea_ram_macro_pkg.sv
../../rtl/bank/sea_bank_pkg.sv
../../rtl/common/sea_ram_1r1w.sv
../../rtl/bank/sea_wait_buf.sv
../../rtl/check/sea_wait_buf_formal_checker.sv
sea_wait_buf_formal.sv
