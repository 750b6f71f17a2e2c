[tasks]
max5
max7

[options]
mode prove

[engines]
abc pdr

[script]
max5: read_slang -G MAX=5 sea_credit_counter.sv sea_credit_checker.sv sea_credit_counter_formal.sv --top sea_credit_counter_formal
max7: read_slang -G MAX=7 sea_credit_counter.sv sea_credit_checker.sv sea_credit_counter_formal.sv --top sea_credit_counter_formal
prep -top sea_credit_counter_formal

[files]
../../rtl/common/sea_credit_counter.sv
../../rtl/check/sea_credit_checker.sv
sea_credit_counter_formal.sv
