bind sea_devmem_write sea_devmem_checker #(
    .BANKS      (BANKS),
    .WRITE_SLOTS(WRITE_SLOTS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_devmem_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .victim_valid     (victim_valid),
    .victim_ready     (victim_ready),
    .victim_index     (victim_index),
    .victim_beat      (victim_beat),
    .victim_done      (victim_done),
    .victim_done_index(victim_done_index),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_awid       (m_axi_awid),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wuser      (m_axi_wuser),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bid        (m_axi_bid),
    .flight_valid     (flight_valid),
    .flight_line      (flight_lines),
    .count            (count)
);

bind sea_devmem_read sea_devmem_read_checker #(
    .BANKS      (BANKS),
    .READ_SLOTS (READ_SLOTS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_read_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rid      (m_axi_rid),
    .fill_read_valid(fill_read_valid),
    .fill_read_ready(fill_read_ready),
    .fill_read_line (fill_read_line),
    .fill_read_mshr (fill_read_mshr),
    .host_read_valid(host_read_valid),
    .host_read_ready(host_read_ready),
    .host_read_line (host_read_line),
    .host_read_tag  (host_read_tag),
    .host_read_slot (host_read_slot),
    .host_data_valid(host_data_valid),
    .host_data_ready(host_data_ready),
    .host_data      (host_data),
    .flight_valid   (flight_valid),
    .count          (count),
    .issue          (issue),
    .head_hazard    (head_hazard)
);

bind sea_devmem_host sea_devmem_host_checker u_host_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (req_valid),
    .req_free   (req_free),
    .in_valid   (in_valid),
    .alloc_found(alloc_found),
    .write_valid(write_valid),
    .write_ready(write_ready),
    .write_line (write_line),
    .write_tag  (write_tag),
    .write_slot (write_slot),
    .stray_beat (stray_beat),
    .err_valid  (err_valid),
    .err_taken  (err_taken),
    .rsp_valid  (rsp_valid),
    .rsp_ready  (rsp_ready),
    .rsp        (rsp)
);

bind sea_bias sea_bias_checker #(
    .BANKS     (BANKS),
    .REQUESTERS(REQUESTERS),
    .OFFER_W   (OFFER_W)
) u_bias_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .busy           (busy),
    .mark_valid     (mark_valid),
    .mark_page      (mark_page),
    .mark_target    (mark_target),
    .finish         (finish),
    .context_valid  (context_valid),
    .context_ready  (context_ready),
    .acquire_valid  (acquire_valid),
    .grant_ack_valid(grant_ack_valid),
    .request        (request),
    .grant          (grant),
    .offer          (offer),
    .failed_valid   (failed_valid),
    .failed_page    (failed_page),
    .grant_any      (grant_any),
    .cache_ready    (cache_ready),
    .answer_valid   (answer_valid),
    .bank_op_valid  (bank_op_valid),
    .bank_op_ready  (bank_op_ready),
    .bank_op_line   (bank_op_line),
    .bank_op_host   (op_pick_host),
    .flip_waiting   (flip_waiting),
    .host_flip_start(start[CONTEXT_HOST]),
    .host_flip_slot (host_slot),
    .host_flip_page (host_start_page)
);

bind sea_bias_flip sea_bias_flip_checker #(
    .BANKS(BANKS)
) u_flip_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .busy      (busy),
    .op_valid  (op_valid),
    .op_ready  (op_ready),
    .op_line   (op_line),
    .op_done   (op_done),
    .done_count(done_count)
);

bind sea_bias_flip sea_bias_flip_formal_checker #(
    .BANKS(BANKS)
) u_flip_formal_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .busy          (busy),
    .finish        (finish),
    .mark_page     (mark_page),
    .restart       (restart),
    .request_valid (request_valid),
    .request_ready (request_ready),
    .request_update(request.update),
    .answer_valid  (answer_valid),
    .answer_error  (answer_error),
    .table_done    (table_done),
    .op_valid      (op_valid),
    .op_ready      (op_ready),
    .op_line       (op_line),
    .op_done       (op_done)
);
