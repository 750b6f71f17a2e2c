bind sea_bank_ops sea_maint_ops_checker #(
    .DEVICE_MEM(DEVICE_MEM),
    .WAITS     (WAITS)
) u_maint_ops_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .wait_free   (wait_free),
    .port_room   (port_room),
    .ops_active  (active_q != '0),
    .claim       (claim),
    .entry_alloc (entry_alloc),
    .entry_source(source_q),
    .op_source   (head.source)
);

bind sea_bank_op_arb sea_maint_arb_checker #(
    .INPUTS  (INPUTS),
    .FLIP_RUN(FLIP_RUN)
) u_maint_arb_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .request   (request),
    .grant     (grant),
    .held      (held_q),
    .seq_ready (seq_ready),
    .offer     (offer),
    .bank_valid(bank.valid),
    .bank_ready(bank.ready),
    .bank_op   (bank.op),
    .maint_room(bank.maint_room)
);
