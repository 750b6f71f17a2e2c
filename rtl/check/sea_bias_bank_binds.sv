bind sea_bank sea_bias_held_checker u_held_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s3_act       (u_decide.act),
    .line_op      (u_decide.line_op),
    .op_from_maint(op_src_e'(u_decide.s3_op.req.port[1:0]) == OP_SRC_MAINT),
    .owner_found  (u_decide.owner_found),
    .owner_victim (u_decide.owner.victim),
    .owner_held   (fill_held[u_decide.owner.index[$clog2(FILLS)-1:0]]),
    .hit          (u_decide.hit)
);
