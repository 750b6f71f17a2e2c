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

bind sea_bank sea_bank_flip_wait_checker #(
    .FILLS (FILLS),
    .WAITS (WAITS),
    .OWNERS(OWNERS)
) u_flip_wait_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flip_entries    (flip_entries),
    .list_nonempty   (u_wait.nonempty_q),
    .list_head       (u_wait.head_q),
    .list_tail       (u_wait.tail_q),
    .list_next       (u_wait.next_q),
    .front_join_valid(front_join_valid),
    .front_join_owner(append_owner),
    .line            (s3_op.req.line),
    .fill_valid      (fill_valid),
    .fill_settled    (fill_settled),
    .fill_line       (fill_line),
    .victim_valid    (victim_valid),
    .victim_acked    (victim_acked),
    .victim_line     (victim_line)
);
