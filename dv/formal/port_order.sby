[tasks]
range
tables

[options]
mode prove
range: depth 4
tables: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -G PAGE_BITS=1 sea_pkg.sv sea_port_pkg.sv sea_port_order_table.sv sea_port_order.sv sea_port_order_formal_checker.sv sea_port_order_formal.sv --top sea_port_order_formal
prep -top sea_port_order_formal
flatten
# range: the line range each table works out from a burst, on its own
range: select -assert-count 1 n:*table_fresh_covers
range: chformal -assert -remove t:$check n:*table_fresh_covers %d
# tables: the order rules, over any range that the range task allows
tables: chformal -assert2assume n:*table_fresh_covers
tables: cutpoint w:u_order.u_read_table.first w:u_order.u_read_table.last w:u_order.u_write_table.first w:u_order.u_write_table.last
opt_clean

[files]
../../rtl/pkg/sea_pkg.sv
../../rtl/port/sea_port_pkg.sv
../../rtl/port/sea_port_order_table.sv
../../rtl/port/sea_port_order.sv
../../rtl/check/sea_port_order_formal_checker.sv
sea_port_order_formal.sv
