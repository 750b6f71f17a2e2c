bind sea_top sea_top_cover #(
    .PORTS(PORTS)
) u_cover (
    .clk                  (clk),
    .rst_n                (rst_n),
    .awvalid              (s_axi_awvalid),
    .awready              (s_axi_awready),
    .awuser               (s_axi_awuser),
    .awsize               (s_axi_awsize),
    .arvalid              (s_axi_arvalid),
    .arready              (s_axi_arready),
    .bvalid               (s_axi_bvalid),
    .bready               (s_axi_bready),
    .bresp                (s_axi_bresp),
    .rvalid               (s_axi_rvalid),
    .rready               (s_axi_rready),
    .rresp                (s_axi_rresp),
    .d2h_req_valid        (d2h_req_valid),
    .d2h_req_opcode       (d2h_req_opcode),
    .h2d_rsp_valid        (h2d_rsp_valid),
    .h2d_rsp_opcode       (h2d_rsp_opcode),
    .h2d_rsp_with_data    (h2d_rsp_with_data),
    .h2d_snp_valid        (h2d_snp_valid),
    .h2d_snp_opcode       (h2d_snp_opcode),
    .h2d_snp_grant_pending(h2d_snp_grant_pending),
    .d2h_snprsp_valid     (d2h_snprsp_valid),
    .d2h_snprsp_opcode    (d2h_snprsp_opcode),
    .d2h_data_valid       (d2h_data_valid),
    .d2h_data_kind        (d2h_data_kind),
    .d2h_data_poison      (d2h_data_poison),
    .h2d_data_valid       (h2d_data_valid),
    .h2d_data_kind        (h2d_data_kind),
    .h2d_data_poison      (h2d_data_poison),
    .h2d_req_valid        (h2d_req_valid),
    .h2d_req_opcode       (h2d_req_opcode),
    .d2h_rsp_valid        (d2h_rsp_valid),
    .d2h_rsp_opcode       (d2h_rsp_opcode),
    .irq                  (irq)
);

bind sea_bank sea_bank_cover #(
    .WAYS (WAYS),
    .SET_W(SET_W),
    .FILLS(FILLS)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .tag_write(tag_write),
    .tag_write_set(tag_write_set),
    .tag_write_ways(tag_write_ways),
    .tag_write_entries(tag_write_entries),
    .upgrade_write  (tag_write && tag_write_entries[0].state == MESI_I && fill_alloc
                     && fill_alloc_upgrade),
    .mshr_alloc(mshr_alloc),
    .s3_req_op(s3_op.req.op),
    .s3_kind(s3_op.kind),
    .alloc_device(alloc_device),
    .bias_answer(u_mshr.answer_hit),
    .bias_answer_device(u_mshr.answer_device),
    .bias_answer_fill(u_mshr.fill_q[u_mshr.answer_index]),
    .fill_prefetch(fill_prefetch),
    .fill_pf_src(fill_pf_src),
    .sweep_done(sweep_done)
);

// the decision stage has no clock of its own
bind sea_bank sea_bank_decide_cover u_decide_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .act          (u_decide.act),
    .kind         (u_decide.s3_op.kind),
    .snoop_op     (u_decide.s3_op.snp.op),
    .grant_pending(u_decide.s3_op.snp.grant_pending),
    .held         (u_decide.held),
    .park         (u_decide.want_park),
    .lost         (u_decide.want_lost),
    .hit          (u_decide.hit),
    .owner_changed(u_decide.owner_changed),
    .entry_stale  (u_decide.s3_entry_stale),
    .way_busy     (u_decide.s3_victim_busy),
    .kill         (u_decide.want_kill),
    .protocol     (u_decide.want_protocol_error)
);

bind sea_bank_data sea_bank_data_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid      (s6_valid_q),
    .dop        (s6_q.dop),
    .dirty      (s6_q.dirty),
    .poison     (s6_q.poison),
    .from_victim(s6_q.snoop_from_victim),
    .snoop_op   (s6_q.op.snp.op),
    .ue         (s6_ue),
    .ue_dirty   (ue_dirty),
    .ue_replay  (ue_replay),
    .scrub      (scrub_valid)
);

bind sea_fill_buf sea_fill_buf_cover #(
    .FILLS(FILLS)
) u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .park        (park_valid),
    .retry       (retry_valid),
    .retry_fill  (retry_fill[INDEX_W-1:0]),
    .parked      (parked_q),
    .snoop_done  (do_snoop),
    .active_index(active_index_q),
    .handoff     (handoff),
    .install     (install_offer_q && install_grant),
    .detached    (detached_q),
    .offer_cancel(offer_cancel)
);

bind sea_mshr_slice sea_mshr_cover #(
    .ENTRIES(ENTRIES)
) u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (valid_q),
    .sent    (sent_q),
    .marked  (marked),
    .retry   (retry_valid),
    .all_busy(&valid_q)
);

bind sea_maint sea_maint_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .go       (go),
    .accept   (accept),
    .go_op    (go_op),
    .go_setway(go_setway)
);

bind sea_err_log sea_err_log_cover #(
    .REPORTERS(REPORTERS)
) u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .report_valid   (report_valid),
    .report         (report),
    .record_overflow(record_overflow)
);

bind sea_bias_flip sea_bias_flip_cover #(
    .CONTEXT(CONTEXT)
) u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (start),
    .busy            (busy),
    .start_target    (start_target),
    .other_marks_page(other_marks_page),
    .answer_error    (answer_valid && answer_error)
);
