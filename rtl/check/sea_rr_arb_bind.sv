bind sea_rr_arb sea_rr_arb_checker #(
    .N(N)
) u_rr_arb_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);
