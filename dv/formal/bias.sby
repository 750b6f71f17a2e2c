[tasks]
contexts

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -G BANKS=1 sea_pkg.sv sea_devmem_pkg.sv sea_bias_bank_if.sv sea_bank_op_if.sv sea_bias_devmem_if.sv sea_bias_regs_if.sv sea_err_if.sv sea_rr_arb.sv sea_ram_macro_pkg.sv sea_ram_1p.sv sea_ram_1p_macro.sv sea_bias_cache.sv sea_bias_flip.sv sea_bias.sv sea_bias_context_formal_checker.sv sea_bias_formal.sv --top sea_bias_formal
prep -top sea_bias_formal
# the bias cache may answer anything at any time
cutpoint w:u_bias.answer_valid w:u_bias.answer w:u_bias.answer_device w:u_bias.answer_error w:u_bias.cache_ready
memory_map
opt_clean

[files]
../../rtl/pkg/sea_pkg.sv
../../rtl/devmem/sea_devmem_pkg.sv
../../rtl/if/sea_bias_bank_if.sv
../../rtl/if/sea_bank_op_if.sv
../../rtl/if/sea_bias_devmem_if.sv
../../rtl/if/sea_bias_regs_if.sv
../../rtl/if/sea_err_if.sv
../../rtl/common/sea_rr_arb.sv
../../rtl/common/sea_ram_macro_pkg.sv
../../rtl/common/sea_ram_1p.sv
../../rtl/common/sea_ram_1p_macro.sv
../../rtl/devmem/sea_bias_cache.sv
../../rtl/devmem/sea_bias_flip.sv
../../rtl/devmem/sea_bias.sv
../../rtl/check/sea_bias_context_formal_checker.sv
sea_bias_formal.sv
