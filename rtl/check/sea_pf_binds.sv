bind sea_pf_stride sea_pf_stride_checker #(
    .BANKS  (BANKS),
    .ENGINES(STRIDE_ENGINES)
) u_stride_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .engine_state (engine_state),
    .engine_stream(engine_stream),
    .ahead        (ahead),
    .pf_valid     (pf_valid),
    .pf_ready     (pf_ready),
    .pf_req       (pf_req)
);

bind sea_pf_walker sea_pf_walker_checker #(
    .PORTS  (PORTS),
    .BANKS  (BANKS),
    .WALKERS(WALKERS)
) u_walker_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .hint_valid    (hint_valid),
    .hint_ready    (hint_ready),
    .probe_valid   (probe_slot_valid),
    .probe_ready   (probe_ready),
    .probe         (probe_slot),
    .pf_valid      (pf_slot_valid),
    .pf_ready      (pf_ready),
    .pf_req        (pf_slot),
    .pf_push       (pf_push),
    .pf_push_ready (pf_push_ready),
    .walker_active (walker_active),
    .frontier_count(frontier_count)
);
