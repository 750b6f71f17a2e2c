rtl/port/sea_port_pkg.sv
rtl/port/sea_port_pipe.sv
rtl/port/sea_port_split.sv
rtl/port/sea_port_order_table.sv
rtl/port/sea_port_order.sv
rtl/port/sea_port_amo.sv
rtl/port/sea_port_ar.sv
rtl/port/sea_port_aw.sv
rtl/port/sea_port_bankq.sv
rtl/port/sea_port_enq.sv
rtl/port/sea_port_answer_queue.sv
rtl/port/sea_port_rrob.sv
rtl/port/sea_port_wrob.sv
rtl/port/sea_port.sv
