[tasks]
h_build
d_build

[options]
mode prove

[engines]
abc pdr

[script]
h_build: read_slang -G ENTRIES=4 -G FILLS=5 -G DEVICE_MEM=0 sea_pkg.sv sea_bank_pkg.sv sea_lreq_if.sv sea_lrsp_if.sv sea_fifo.sv sea_mshr_slice.sv sea_mshr_formal_checker.sv sea_mshr_formal.sv --top sea_mshr_formal
d_build: read_slang -G ENTRIES=4 -G FILLS=5 -G DEVICE_MEM=1 sea_pkg.sv sea_bank_pkg.sv sea_lreq_if.sv sea_lrsp_if.sv sea_fifo.sv sea_mshr_slice.sv sea_mshr_formal_checker.sv sea_mshr_formal.sv --top sea_mshr_formal
prep -top sea_mshr_formal
memory_map
opt_clean

[files]
../../rtl/pkg/sea_pkg.sv
../../rtl/bank/sea_bank_pkg.sv
../../rtl/if/sea_lreq_if.sv
../../rtl/if/sea_lrsp_if.sv
../../rtl/common/sea_fifo.sv
../../rtl/bank/sea_mshr_slice.sv
../../rtl/check/sea_mshr_formal_checker.sv
sea_mshr_formal.sv
