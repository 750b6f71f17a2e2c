[tasks]
banks8

[options]
mode bmc
depth 18

[engines]
smtbmc yices

[script]
banks8: read_slang -G BANKS=8 sea_pkg.sv sea_devmem_pkg.sv sea_bias_flip.sv sea_bias_flip_formal_checker.sv sea_bias_flip_formal.sv --top sea_bias_flip_formal
prep -top sea_bias_flip_formal

[files]
../../rtl/pkg/sea_pkg.sv
../../rtl/devmem/sea_devmem_pkg.sv
../../rtl/devmem/sea_bias_flip.sv
../../rtl/check/sea_bias_flip_formal_checker.sv
sea_bias_flip_formal.sv
