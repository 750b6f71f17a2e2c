[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -G DEPTH=3 sea_fifo.sv sea_fifo_checker.sv sea_fifo_formal.sv --top sea_fifo_formal
depth4: read_slang -G DEPTH=4 sea_fifo.sv sea_fifo_checker.sv sea_fifo_formal.sv --top sea_fifo_formal
prep -top sea_fifo_formal

[files]
../../rtl/common/sea_fifo.sv
../../rtl/check/sea_fifo_checker.sv
sea_fifo_formal.sv
