# M49 against the unchanged replay unit. the wrapper clears the index bits above a victim
# entry's, which the bank never sets: the only victim origin is the re-entry unit's choice,
# built as FILL_IDX_W'(v) for v below VICTIMS_PER_BANK and reset to zero
[gold]
read_slang gold/rtl/pkg/sea_pkg.sv gold/rtl/bank/sea_bank_pkg.sv gold/rtl/bank/sea_bank_replay.sv dv/mutants/sea_bank_replay_wrap.sv --top sea_bank_replay_wrap
prep -top sea_bank_replay_wrap
memory_map
opt_clean

[gate]
read_slang rtl/pkg/sea_pkg.sv rtl/bank/sea_bank_pkg.sv rtl/bank/sea_bank_replay.sv dv/mutants/sea_bank_replay_wrap.sv --top sea_bank_replay_wrap
prep -top sea_bank_replay_wrap
memory_map
opt_clean

# the constrained op must reach the partitions of the replay unit whole
[match sea_bank_replay_wrap]
gold-nomatch u_replay.s1_op*
gate-nomatch u_replay.s1_op*
gold-nomatch s1_bank*
gate-nomatch s1_bank*

[strategy sat]
use sat
depth 5
