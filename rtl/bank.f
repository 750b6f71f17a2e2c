rtl/bank/sea_bank_pkg.sv
rtl/bank/sea_amo_alu.sv
rtl/bank/sea_plru.sv
rtl/bank/sea_tag_array.sv
rtl/bank/sea_data_array.sv
rtl/bank/sea_bank_merge_fifo.sv
rtl/bank/sea_bank_skid.sv
rtl/bank/sea_bank_rsp_queue.sv
rtl/bank/sea_bank_snoop_queue.sv
rtl/bank/sea_bank_sweep.sv
rtl/bank/sea_wait_buf.sv
rtl/bank/sea_victim_buf.sv
rtl/bank/sea_mshr_slice.sv
rtl/bank/sea_fill_buf.sv
rtl/bank/sea_bank_match.sv
rtl/bank/sea_bank_lookup.sv
rtl/bank/sea_bank_confirm.sv
rtl/bank/sea_bank_decide.sv
rtl/bank/sea_bank_return.sv
rtl/bank/sea_bank_data.sv
rtl/bank/sea_bank_arb.sv
rtl/bank/sea_bank_ops.sv
rtl/bank/sea_bank_op_arb.sv
rtl/bank/sea_bank_pf.sv
rtl/bank/sea_bank_reentry.sv
rtl/bank/sea_bank_replay.sv
rtl/bank/sea_bank_outq.sv
rtl/bank/sea_bank.sv
