rtl/check/sea_fifo_checker.sv
rtl/check/sea_handshake_checker.sv
rtl/check/sea_credit_checker.sv
rtl/check/sea_common_binds.sv
rtl/check/sea_rr_arb_checker.sv
rtl/check/sea_rr_arb_bind.sv
