rtl/devmem/sea_devmem_pkg.sv
rtl/if/sea_devmem_bank_if.sv
rtl/if/sea_bias_bank_if.sv
rtl/if/sea_bias_regs_if.sv
rtl/if/sea_bias_devmem_if.sv
rtl/devmem/sea_devmem_write.sv
rtl/devmem/sea_devmem_read.sv
rtl/devmem/sea_devmem_host.sv
rtl/devmem/sea_devmem.sv
rtl/devmem/sea_bias_cache.sv
rtl/devmem/sea_bias_flip.sv
rtl/devmem/sea_bias.sv
