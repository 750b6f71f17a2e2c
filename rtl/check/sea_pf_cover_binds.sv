bind sea_pf_stride sea_pf_stride_cover #(
    .ENGINES(ENGINES)
) u_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .state(engine_state)
);

bind sea_pf_walk sea_pf_walk_cover u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .active  (active),
    .start   (start),
    .idle_out(idle_out),
    .done    (done),
    .overflow(overflow)
);

bind sea_pf_walker sea_pf_walker_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .answer_valid (a1_valid),
    .answer_status(a1_answer.status),
    .null_pointer (a1_answer.word == '0),
    .unmapped     (a2_dropped),
    .hint_dropped (hint_dropped)
);
