bind sea_pf_stride sea_pf_stride_checker #(
    .BANKS  (BANKS),
    .ENGINES(STRIDE_ENGINES)
) u_stride_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .engine_state (engine_state),
    .engine_stream(engine_stream),
    .ahead        (ahead),
    .pf_valid     (slot_valid),
    .pf_ready     (pf_ready),
    .pf_req       (slot)
);
