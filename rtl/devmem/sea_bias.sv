module sea_bias
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter int unsigned BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    sea_bias_bank_if.bias   lookup[BANKS],
    sea_bank_op_if.seq      ops   [BANKS],
    sea_bias_devmem_if.bias devmem,
    sea_bias_regs_if.bias   regs,
    sea_err_if.src          errors
);

  localparam int unsigned REQUESTERS = BANKS + 1 + FLIP_CONTEXTS;
  localparam int unsigned REQ_HOST = BANKS;
  localparam int unsigned REQ_CONTEXT = BANKS + 1;
  localparam int unsigned REQ_IDX_W = $clog2(REQUESTERS);
  localparam int unsigned OFFER_W = MSHR_IDX_W + PAGE_W + 2;

  // requests into the cache
  logic [REQUESTERS-1:0] request;
  logic [REQUESTERS-1:0] grant;
  logic [REQ_IDX_W-1:0] grant_index;
  logic grant_any;
  bias_request_t chosen;
  logic cache_ready;

  // cache answers
  logic answer_valid;
  bias_request_t answer;
  logic answer_device;
  logic answer_error;

  // failed pages; flushed once a flip has cleared the device's copies
  logic [FAILED_PAGES-1:0] failed_valid;
  logic [FAILED_PAGES-1:0] failed_flushed;
  logic [FAILED_PAGES-1:0][PAGE_W-1:0] failed_page;
  logic [FAILED_PAGES-1:0] failed_match;
  logic [FAILED_PAGES-1:0] failed_free;
  logic [FAILED_PAGES-1:0] failed_alloc;
  logic failed_hit;
  logic failed_hit_flushed;
  logic failed_full;
  logic failed_set;
  logic failed_clear;
  logic failed_flush;
  logic bank_device;
  logic host_device;
  logic [FLIP_CONTEXTS-1:0] context_device;
  logic [FLIP_CONTEXTS-1:0] context_failed;

  // flip contexts
  logic [FLIP_CONTEXTS-1:0] start;
  logic [PAGE_W-1:0] host_start_page;
  logic [FLIP_CONTEXTS-1:0] other_marks;
  logic [FLIP_CONTEXTS-1:0] busy;
  logic [FLIP_CONTEXTS-1:0] mark_valid;
  logic [FLIP_CONTEXTS-1:0][PAGE_W-1:0] mark_page;
  logic [FLIP_CONTEXTS-1:0] mark_target;
  logic [FLIP_CONTEXTS-1:0] finish;
  logic [FLIP_CONTEXTS-1:0] flip_failed;
  logic [FLIP_CONTEXTS-1:0] flip_flushed;
  logic [FLIP_CONTEXTS-1:0] pass_home;
  logic [FLIP_CONTEXTS-1:0] serve_host;
  logic [FAILED_PAGES-1:0] failed_flushed_now;
  logic [FLIP_CONTEXTS-1:0] context_valid;
  logic [FLIP_CONTEXTS-1:0] context_ready;
  bias_request_t context_request[FLIP_CONTEXTS];
  logic [FLIP_CONTEXTS-1:0] context_answer;
  logic [FLIP_CONTEXTS-1:0] table_done;
  logic [FLIP_CONTEXTS-1:0][BANKS-1:0] op_valid;
  logic [FLIP_CONTEXTS-1:0][BANKS-1:0] op_ready;
  logic [FLIP_CONTEXTS-1:0][BANKS-1:0][LINE_ADDR_W-1:0] op_line;
  logic [FLIP_CONTEXTS-1:0][BANKS-1:0] op_done;
  logic [BANKS-1:0] op_turn;
  logic [BANKS-1:0] op_held;
  logic [BANKS-1:0] op_held_host;
  logic [BANKS-1:0] op_pick_host;
  logic [FLIP_CONTEXTS-1:0] acquire_valid;
  logic [FLIP_CONTEXTS-1:0][LINE_ADDR_W-1:0] acquire_line;
  logic [FLIP_CONTEXTS-1:0] grant_ack_valid;

  // software command
  logic go_outside;

  // host request decision
  logic [PAGE_W-1:0] answer_page;
  logic marked_to_host;
  logic marked_to_device;
  logic marked_serving;
  logic host_answer;

  // host requests waiting for the host flip context, in age order
  logic [HOST_SLOTS-1:0] flip_waiting;
  logic [HOST_SLOTS-1:0][HOST_SLOTS-1:0] flip_ahead;
  logic [HOST_SLOT_W-1:0] host_slot;
  logic host_wants_flip;
  logic host_first;
  logic host_joins;
  logic waiter_left;

  logic [BANKS-1:0][MSHR_IDX_W-1:0] bank_mshr;
  logic [BANKS-1:0][PAGE_W-1:0] bank_page;

  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  logic [REQUESTERS-1:0][OFFER_W-1:0] offer;
  logic [BANKS-1:0] bank_op_valid;
  logic [BANKS-1:0] bank_op_ready;
  logic [BANKS-1:0][LINE_ADDR_W-1:0] bank_op_line;
  // verilator lint_on UNUSEDSIGNAL

  // requesters
  for (genvar b = 0; b < BANKS; b++) begin : g_lookup
    assign request[b] = lookup[b].lookup_valid;
    assign bank_mshr[b] = lookup[b].lookup_mshr;
    assign bank_page[b] = lookup[b].lookup_line[LINE_ADDR_W-1:LINE_IN_PAGE_W];
    assign lookup[b].lookup_ready = cache_ready && grant[b];
    assign lookup[b].answer_valid = answer_valid && answer.source == BSRC_BANK &&
        answer.bank == BANK_IDX_W'(b);
    assign lookup[b].answer_mshr = answer.id;
    assign lookup[b].answer_device = bank_device;
    assign lookup[b].dev_window = regs.dev_window;
    assign lookup[b].mark_valid = mark_valid;
    assign lookup[b].mark_page = mark_page;
    assign lookup[b].pass_home = pass_home;
  end
  assign request[REQ_HOST] = devmem.host_lookup_valid;
  assign devmem.host_lookup_ready = cache_ready && grant[REQ_HOST];
  for (genvar c = 0; c < FLIP_CONTEXTS; c++) begin : g_context_request
    assign request[REQ_CONTEXT+c] = context_valid[c];
    assign context_ready[c] = cache_ready && grant[REQ_CONTEXT+c];
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      offer[b] = {2'b00, bank_mshr[b], bank_page[b]};
    end
    offer[REQ_HOST] = {
      2'b00,
      MSHR_IDX_W'(devmem.host_lookup_slot),
      devmem.host_lookup_line[LINE_ADDR_W-1:LINE_IN_PAGE_W]
    };
    for (int c = 0; c < FLIP_CONTEXTS; c++) begin
      offer[REQ_CONTEXT+c] = {
        context_request[c].update,
        context_request[c].value,
        context_request[c].id,
        context_request[c].page
      };
    end
  end

  sea_rr_arb #(
      .N(REQUESTERS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .advance    (cache_ready),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_any)
  );

  always_comb begin
    chosen = '0;
    if (grant_index == REQ_IDX_W'(REQ_HOST)) begin
      chosen.source = BSRC_HOST;
      chosen.id     = MSHR_IDX_W'(devmem.host_lookup_slot);
      chosen.page   = devmem.host_lookup_line[LINE_ADDR_W-1:LINE_IN_PAGE_W];
    end else if (grant_index == REQ_IDX_W'(REQ_CONTEXT + CONTEXT_SW)) begin
      chosen = context_request[CONTEXT_SW];
    end else if (grant_index == REQ_IDX_W'(REQ_CONTEXT + CONTEXT_HOST)) begin
      chosen = context_request[CONTEXT_HOST];
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (grant_index == REQ_IDX_W'(b)) begin
          chosen.source = BSRC_BANK;
          chosen.bank   = BANK_IDX_W'(b);
          chosen.id     = bank_mshr[b];
          chosen.page   = bank_page[b];
        end
      end
    end
  end

  sea_bias_cache u_cache (
      .clk                (clk),
      .rst_n              (rst_n),
      .dev_base           (regs.dev_window.base),
      .bias_base          (regs.bias_base),
      .clear              (regs.config_write),
      .req_valid          (grant_any),
      .req_ready          (cache_ready),
      .req                (chosen),
      .hold_errors        (failed_full && !failed_hit),
      .answer_valid       (answer_valid),
      .answer             (answer),
      .answer_device      (answer_device),
      .answer_error       (answer_error),
      .table_read_valid   (devmem.table_read_valid),
      .table_read_ready   (devmem.table_read_ready),
      .table_read_line    (devmem.table_read_line),
      .table_data_valid   (devmem.table_data_valid),
      .table_data_error   (devmem.table_data_error),
      .table_data         (devmem.table_data),
      .table_write_valid  (devmem.table_write_valid),
      .table_write_ready  (devmem.table_write_ready),
      .table_write_line   (devmem.table_write_line),
      .table_write_word   (devmem.table_write_word),
      .table_write_data   (devmem.table_write_data),
      .table_write_context(devmem.table_write_context),
      .hit                (regs.bias_hit),
      .miss               (regs.bias_miss),
      .err_valid          (errors.valid),
      .err_line           (errors.err.line)
  );

  assign errors.lost         = 1'b0;
  assign errors.err.kind     = ERR_BIAS_TABLE;
  assign errors.err.bank     = '0;
  assign errors.err.set      = '0;
  assign errors.err.way      = '0;
  assign errors.err.word     = '0;
  assign errors.err.syndrome = '0;
  assign errors.err.more_ce  = '0;
  assign errors.err.more_ue  = '0;

  assign answer_page = answer.page;

  // failed pages
  always_comb begin
    failed_free = '0;
    failed_alloc = '0;
    for (int f = 0; f < FAILED_PAGES; f++) begin
      failed_match[f] = failed_valid[f] && failed_page[f] == answer_page;
      failed_free[f]  = !failed_valid[f];
    end
    for (int f = FAILED_PAGES - 1; f >= 0; f--) begin
      if (failed_free[f]) begin
        failed_alloc = '0;
        failed_alloc[f] = 1'b1;
      end
    end
  end
  assign failed_hit = failed_match != '0;
  assign failed_hit_flushed = (failed_match & failed_flushed) != '0;
  assign failed_full = failed_free == '0;

  // A read error enters the page. A flip's table update that fails marks it flushed, because
  // the flip has already cleared the device's copies. A good read of host bias or a good
  // update leaves the table and the cache agreeing, so the page leaves.
  assign failed_set = answer_valid && answer_error;
  assign failed_flush = failed_set && answer.source == BSRC_CONTEXT && answer.update;
  assign failed_clear = answer_valid && !answer_error && failed_hit &&
      (answer.update || !answer_device);

  always_ff @(posedge clk) begin
    if (!rst_n || regs.config_write) begin
      failed_valid <= '0;
    end else begin
      for (int f = 0; f < FAILED_PAGES; f++) begin
        if (failed_set && !failed_hit && failed_alloc[f]) begin
          failed_valid[f] <= 1'b1;
        end else if (failed_clear && failed_match[f]) begin
          failed_valid[f] <= 1'b0;
        end
      end
    end
  end

  // a flip that has flushed its page leaves no line the device read directly
  always_comb begin
    for (int f = 0; f < FAILED_PAGES; f++) begin
      failed_flushed_now[f] = 1'b0;
      for (int c = 0; c < FLIP_CONTEXTS; c++) begin
        failed_flushed_now[f] |= flip_flushed[c] && failed_page[f] == mark_page[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < FAILED_PAGES; f++) begin
      if (failed_set && !failed_hit && failed_alloc[f]) begin
        failed_page[f]    <= answer_page;
        failed_flushed[f] <= failed_flush;
      end else if ((failed_flush && failed_match[f]) || failed_flushed_now[f]) begin
        failed_flushed[f] <= 1'b1;
      end
    end
  end

  // Banks see a failed page as host bias. A host request flips it to host bias first unless a
  // flip has flushed it, so no line the device read directly stays behind. A flip always
  // flushes a failed page.
  assign bank_device = answer_device && !failed_hit;
  assign host_device = (answer_device || answer_error) && !failed_hit_flushed;
  for (genvar c = 0; c < FLIP_CONTEXTS; c++) begin : g_context_device
    assign context_failed[c] = answer_error || failed_hit;
    assign context_device[c] = context_failed[c] ? !mark_target[c] : answer_device;
  end

  // host requests: park behind a flip to host bias, or start one for a device-bias page
  always_comb begin
    marked_to_host   = 1'b0;
    marked_to_device = 1'b0;
    marked_serving   = 1'b0;
    for (int c = 0; c < FLIP_CONTEXTS; c++) begin
      if (mark_valid[c] && mark_page[c] == answer_page) begin
        marked_to_host |= !mark_target[c];
        marked_to_device |= mark_target[c];
        marked_serving |= serve_host[c];
      end
    end
  end

  // Under a flip to device bias a request is served as host bias once the flip serves the
  // page so, or while its own lookup gives host bias. A device-bias answer before then means
  // the flip has not yet found the page in device bias or ends at once, so the request parks
  // until the flip ends. A failed page parks until the first flush ends.
  assign host_answer = answer_valid && answer.source == BSRC_HOST;
  assign devmem.host_answer_valid = host_answer;
  assign devmem.host_answer_slot = HOST_SLOT_W'(answer.id);
  assign devmem.host_answer_park = marked_to_host || (host_device && !marked_serving);
  assign devmem.flip_release = |finish || |flip_flushed || waiter_left;

  // Only the oldest request waiting for the host context may start a flip, so a request
  // waits for the flips of at most HOST_SLOTS - 1 others. A waiter that leaves without a flip
  // releases the parked requests, because the next oldest may have been refused meanwhile.
  assign host_slot = HOST_SLOT_W'(answer.id);
  assign host_wants_flip = host_answer && host_device && !marked_to_host && !marked_to_device;
  assign host_first = flip_waiting[host_slot] ? (flip_waiting & flip_ahead[host_slot]) == '0 :
      flip_waiting == '0;
  assign start[CONTEXT_HOST] = host_wants_flip && host_first && !busy[CONTEXT_HOST];
  assign host_joins = host_wants_flip && !start[CONTEXT_HOST] && !flip_waiting[host_slot];
  assign waiter_left = host_answer && flip_waiting[host_slot] && !host_wants_flip;
  assign host_start_page = answer_page;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_waiting <= '0;
    end else if (host_answer) begin
      flip_waiting[host_slot] <= host_wants_flip && !start[CONTEXT_HOST];
    end
  end

  // a request joining the wait is behind every request already waiting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_ahead <= '0;
    end else if (host_joins) begin
      for (int s = 0; s < HOST_SLOTS; s++) begin
        flip_ahead[s][host_slot] <= 1'b0;
      end
      flip_ahead[host_slot] <= flip_waiting;
    end
  end

  // software command
  assign go_outside = (regs.flip_page < regs.dev_window.base) ||
      (regs.flip_page >= regs.dev_window.limit);

  assign start[CONTEXT_SW] = regs.flip_go && !busy[CONTEXT_SW] && !go_outside;
  assign regs.flip_refused = regs.flip_go && (busy[CONTEXT_SW] || go_outside);
  assign regs.flip_busy = busy[CONTEXT_SW];
  assign regs.flip_done = finish[CONTEXT_SW];
  assign regs.flip_failed = finish[CONTEXT_SW] && flip_failed[CONTEXT_SW];
  assign regs.flip_active = |busy;

  // contexts
  for (genvar c = 0; c < FLIP_CONTEXTS; c++) begin : g_context
    localparam int unsigned OTHER = FLIP_CONTEXTS - 1 - c;
    localparam op_src_e SOURCE = (c == CONTEXT_SW) ? OP_SRC_FLIP_SW : OP_SRC_FLIP_HOST;

    // only the software context waits, because a host flip never starts on a marked page
    if (c == CONTEXT_SW) begin : g_wait
      assign other_marks[c] = mark_valid[OTHER] && mark_page[OTHER] == mark_page[c];
    end else begin : g_no_wait
      assign other_marks[c] = 1'b0;
    end
    assign context_answer[c] = answer_valid && answer.source == BSRC_CONTEXT &&
        answer.id[0] == 1'(c);
    assign table_done[c] = devmem.table_write_done && devmem.table_write_done_context == 1'(c);

    for (genvar b = 0; b < BANKS; b++) begin : g_done
      assign op_done[c][b] = ops[b].done && ops[b].done_source == SOURCE;
    end

    sea_bias_flip #(
        .BANKS  (BANKS),
        .CONTEXT(c)
    ) u_flip (
        .clk             (clk),
        .rst_n           (rst_n),
        .start           (start[c]),
        .start_page      ((c == CONTEXT_SW) ? regs.flip_page : host_start_page),
        .start_target    ((c == CONTEXT_SW) ? regs.flip_target : 1'b0),
        .other_marks_page(other_marks[c]),
        .busy            (busy[c]),
        .mark_valid      (mark_valid[c]),
        .mark_page       (mark_page[c]),
        .mark_target     (mark_target[c]),
        .finish          (finish[c]),
        .request_valid   (context_valid[c]),
        .request_ready   (context_ready[c]),
        .request         (context_request[c]),
        .answer_valid    (context_answer[c]),
        .answer_device   (context_device[c]),
        .answer_error    (answer_error),
        .answer_failed   (context_failed[c]),
        .failed          (flip_failed[c]),
        .flushed         (flip_flushed[c]),
        .pass_home       (pass_home[c]),
        .serve_host      (serve_host[c]),
        .table_done      (table_done[c]),
        .op_valid        (op_valid[c]),
        .op_ready        (op_ready[c]),
        .op_line         (op_line[c]),
        .op_done         (op_done[c]),
        .acquire_valid   (acquire_valid[c]),
        .acquire_ready   (devmem.acquire_ready),
        .acquire_line    (acquire_line[c]),
        .bias_grant      (devmem.bias_grant),
        .grant_ack_valid (grant_ack_valid[c]),
        .grant_ack_ready (devmem.grant_ack_ready)
    );
  end

  // only the software context flips to device bias
  assign devmem.acquire_valid   = acquire_valid[CONTEXT_SW];
  assign devmem.acquire_line    = acquire_line[CONTEXT_SW];
  assign devmem.grant_ack_valid = grant_ack_valid[CONTEXT_SW];

  // line operations: the contexts take turns at a bank both want, and an offer stays with its
  // context until the bank takes it
  for (genvar b = 0; b < BANKS; b++) begin : g_ops
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        op_turn[b] <= 1'b0;
        op_held[b] <= 1'b0;
        op_held_host[b] <= 1'b0;
      end else begin
        if (ops[b].valid && ops[b].ready) op_turn[b] <= !op_turn[b];
        op_held[b] <= ops[b].valid && !ops[b].ready;
        op_held_host[b] <= op_pick_host[b];
      end
    end

    assign op_pick_host[b] = op_held[b] ? op_held_host[b] :
        op_valid[CONTEXT_HOST][b] && (!op_valid[CONTEXT_SW][b] || op_turn[b]);
    assign ops[b].valid = op_valid[CONTEXT_SW][b] || op_valid[CONTEXT_HOST][b];
    assign ops[b].op.kind = MAINT_CLEAN_INV;
    assign ops[b].op.by_setway = 1'b0;
    assign ops[b].op.line = op_pick_host[b] ? op_line[CONTEXT_HOST][b] : op_line[CONTEXT_SW][b];
    assign ops[b].op.set = '0;
    assign ops[b].op.way = '0;
    assign ops[b].op.source = op_pick_host[b] ? OP_SRC_FLIP_HOST : OP_SRC_FLIP_SW;
    assign op_ready[CONTEXT_SW][b] = ops[b].ready && !op_pick_host[b];
    assign op_ready[CONTEXT_HOST][b] = ops[b].ready && op_pick_host[b];

    assign bank_op_valid[b] = ops[b].valid;
    assign bank_op_ready[b] = ops[b].ready;
    assign bank_op_line[b] = ops[b].op.line;
  end

endmodule
