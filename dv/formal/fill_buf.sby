[tasks]
fills3

[options]
mode prove

[engines]
abc pdr

[script]
fills3: read_slang -G FILLS=3 sea_pkg.sv sea_ram_macro_pkg.sv sea_bank_pkg.sv sea_ram_1r1w.sv sea_amo_alu.sv sea_fill_buf.sv sea_fill_formal_checker.sv sea_fill_formal.sv --top sea_fill_formal
prep -top sea_fill_formal
memory_map
opt_clean

[files]
../../rtl/pkg/sea_pkg.sv
../../rtl/common/sea_ram_macro_pkg.sv
../../rtl/bank/sea_bank_pkg.sv
../../rtl/common/sea_ram_1r1w.sv
../../rtl/bank/sea_amo_alu.sv
../../rtl/bank/sea_fill_buf.sv
../../rtl/check/sea_fill_formal_checker.sv
sea_fill_formal.sv
