[tasks]
n3
n4

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang -G N=3 sea_rr_arb.sv sea_rr_arb_checker.sv sea_rr_arb_formal.sv --top sea_rr_arb_formal
n4: read_slang -G N=4 sea_rr_arb.sv sea_rr_arb_checker.sv sea_rr_arb_formal.sv --top sea_rr_arb_formal
prep -top sea_rr_arb_formal

[files]
../../rtl/common/sea_rr_arb.sv
../../rtl/check/sea_rr_arb_checker.sv
sea_rr_arb_formal.sv
