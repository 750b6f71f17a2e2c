bind sea_fifo sea_fifo_checker #(
    .DATA_W($bits(T)),
    .DEPTH (DEPTH)
) u_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind sea_credit_counter sea_credit_checker #(
    .MAX(MAX)
) u_credit_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (load),
    .load_value(load_value),
    .spend     (spend),
    .give      (give),
    .count     (count),
    .available (available)
);
