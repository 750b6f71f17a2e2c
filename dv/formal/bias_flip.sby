[tasks]
banks8
table8

[options]
banks8: mode bmc
banks8: depth 18
table8: mode prove

[engines]
banks8: smtbmc yices
table8: abc pdr

[script]
read_slang -G BANKS=8 sea_pkg.sv sea_devmem_pkg.sv sea_bias_flip.sv sea_bias_flip_formal_checker.sv sea_bias_flip_formal.sv --top sea_bias_flip_formal
prep -top sea_bias_flip_formal
# table8: the table write rule alone, unbounded
table8: select -assert-count 1 n:*finish_after_table_write
table8: chformal -assert -remove t:$check n:*finish_after_table_write %d
table8: opt_clean

[files]
../../rtl/pkg/sea_pkg.sv
../../rtl/devmem/sea_devmem_pkg.sv
../../rtl/devmem/sea_bias_flip.sv
../../rtl/check/sea_bias_flip_formal_checker.sv
sea_bias_flip_formal.sv
