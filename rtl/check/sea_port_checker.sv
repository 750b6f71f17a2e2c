module sea_port_checker
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter  int unsigned BANKS        = 4,
    parameter  int unsigned READ_SLOTS   = 32,
    parameter  int unsigned WRITE_BURSTS = 16,
    parameter  int unsigned HOLD_DEPTH   = 2,
    localparam int unsigned BANK_W       = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned SLOT_W       = (READ_SLOTS > 1) ? $clog2(READ_SLOTS) : 1,
    localparam int unsigned BURST_W      = (WRITE_BURSTS > 1) ? $clog2(WRITE_BURSTS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [  AXI_ID_W-1:0] s_axi_awid,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [           7:0] s_axi_awlen,
    input logic [           2:0] s_axi_awsize,
    input logic [           1:0] s_axi_awburst,
    input logic [  AWUSER_W-1:0] s_axi_awuser,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [AXI_DATA_W-1:0] s_axi_wdata,
    input logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                  s_axi_wlast,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [  AXI_ID_W-1:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [  AXI_ID_W-1:0] s_axi_arid,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [           7:0] s_axi_arlen,
    input logic [           2:0] s_axi_arsize,
    input logic [           1:0] s_axi_arburst,
    input logic [  ARUSER_W-1:0] s_axi_aruser,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,
    input logic [  AXI_ID_W-1:0] s_axi_rid,
    input logic [AXI_DATA_W-1:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  s_axi_rlast,

    // reorder buffers
    input logic                read_alloc_valid,
    input logic [  SLOT_W-1:0] read_alloc_slot,
    input logic [AXI_ID_W-1:0] read_alloc_id,
    input logic                read_release_valid,
    input logic [  SLOT_W-1:0] read_release_slot,
    input logic                write_alloc_valid,
    input logic [ BURST_W-1:0] write_alloc_burst,
    input logic [AXI_ID_W-1:0] write_alloc_id,
    input logic                write_release_valid,
    input logic [ BURST_W-1:0] write_release_burst,
    input logic                amo_sent,

    // w beats against awlen
    input logic beat_taken,
    input logic beat_last,
    input logic beat_wlast,

    // bank side
    input logic      [BANKS-1:0] issue_valid,
    input logic      [BANKS-1:0] issue_ready,
    input bank_req_t [BANKS-1:0] issue_req,
    input logic                  rsp_valid,
    input rsp_kind_e             rsp_kind,
    input logic      [TXN_W-1:0] rsp_txn,
    input logic                  rsp_resp_okay,
    input logic                  rsp_beat,
    input logic                  rsp_last,

    // store offer and held reads
    input logic                            offer_valid,
    input logic    [BANK_W-1:0]            offer_bank,
    input logic    [ TXN_W-1:0]            offer_txn,
    input logic    [ BANKS-1:0]            queue_valid,
    input req_op_e [ BANKS-1:0]            queue_op,
    input logic    [ BANKS-1:0][TXN_W-1:0] queue_txn,
    input logic                            held_push,
    input logic                            held_pop,
    input logic    [       2:0]            held_count,

    // handshake order: entries taken, lines reaching the bank queues
    input logic [    ORDER_W-1:0] read_order_index,
    input logic [    ORDER_W-1:0] write_order_index,
    input logic                   read_pass_valid,
    input logic [LINE_ADDR_W-1:0] read_pass_line,
    input logic [    ORDER_W-1:0] read_pass_order,
    input logic                   read_pass_last,
    input logic                   read_local_done_valid,
    input logic [    ORDER_W-1:0] read_local_done_order,
    input logic                   write_pass_valid,
    input logic [LINE_ADDR_W-1:0] write_pass_line,
    input logic [    ORDER_W-1:0] write_pass_order,
    input logic                   write_pass_last,
    input logic                   write_pass_local,
    input logic [            1:0] write_pass_resp,

    // read line records as they take their slots, and the entries the port ends
    input logic                     read_alloc_ready,
    input logic                     read_alloc_first,
    input logic                     read_alloc_last,
    input logic [      ORDER_W-1:0] read_alloc_order,
    input logic                     read_alloc_local,
    input logic [              1:0] read_alloc_resp,
    input logic                     read_alloc_keep,
    input logic                     read_alloc_reuse,
    input logic [       SLOT_W-1:0] read_alloc_first_slot,
    input logic [ORDER_ENTRIES-1:0] read_order_done,

    // record waiting at the split, and the burst open on r
    input logic              read_split_valid,
    input logic              read_burst_open,
    input logic              read_pick_load,
    input logic [SLOT_W-1:0] read_pick_slot
);

  localparam int unsigned ID_COUNT = 1 << AXI_ID_W;
  localparam int unsigned TXN_COUNT = 1 << TXN_W;
  localparam int unsigned BEATS_W = 16;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [AWUSER_W-1:0]   user;
  } aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [ARUSER_W-1:0]   user;
  } ar_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } r_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_t;

  // handshakes on every channel; a master may drop valid in reset, so the address and write
  // data checks rest while the port is closed
  sea_handshake_checker #(
      .T(aw_t)
  ) u_aw (
      .clk    (clk),
      .rst_n  (rst_n && enable),
      .valid  (s_axi_awvalid),
      .ready  (s_axi_awready),
      .payload({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awuser})
  );

  sea_handshake_checker #(
      .T(w_t)
  ) u_w (
      .clk    (clk),
      .rst_n  (rst_n && enable),
      .valid  (s_axi_wvalid),
      .ready  (s_axi_wready),
      .payload({s_axi_wdata, s_axi_wstrb, s_axi_wlast})
  );

  sea_handshake_checker #(
      .T(ar_t)
  ) u_ar (
      .clk    (clk),
      .rst_n  (rst_n && enable),
      .valid  (s_axi_arvalid),
      .ready  (s_axi_arready),
      .payload({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_aruser})
  );

  sea_handshake_checker #(
      .T(r_t)
  ) u_r (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_rvalid),
      .ready  (s_axi_rready),
      .payload({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast})
  );

  sea_handshake_checker #(
      .T(b_t)
  ) u_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_bvalid),
      .ready  (s_axi_bready),
      .payload({s_axi_bid, s_axi_bresp})
  );

  // a load's data fields are not defined at the port, so they are left out of its payload
  for (genvar b = 0; b < BANKS; b++) begin : g_issue
    bank_req_t held_view;

    always_comb begin
      held_view = issue_req[b];
      if (issue_req[b].op == REQ_LOAD) begin
        held_view.mask = '0;
        held_view.data = '0;
        held_view.amo_op = AMO_ADD;
        held_view.amo_wide = 1'b0;
        held_view.amo_offset = '0;
        held_view.amo_compare = '0;
      end
    end

    sea_handshake_checker #(
        .T(bank_req_t)
    ) u_issue (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (issue_valid[b]),
        .ready  (issue_ready[b]),
        .payload(held_view)
    );

    issue_in_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[b] && BANKS > 1 |-> 32'(issue_req[b].line) % BANKS == b);
  end

  closed_while_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    !enable |-> !s_axi_awready && !s_axi_arready && !s_axi_wready);

  wlast_matches_awlen :
  assert property (@(posedge clk) disable iff (!rst_n) beat_taken |-> beat_wlast == beat_last);

  // per-id order: every slot retires in the order its id allocated
  logic [    ID_COUNT-1:0][        15:0] read_next_alloc;
  logic [    ID_COUNT-1:0][        15:0] read_next_release;
  logic [  READ_SLOTS-1:0][        15:0] read_ticket;
  logic [  READ_SLOTS-1:0][AXI_ID_W-1:0] read_slot_id;
  logic [  READ_SLOTS-1:0]               read_busy;
  logic [    ID_COUNT-1:0][        15:0] write_next_alloc;
  logic [    ID_COUNT-1:0][        15:0] write_next_release;
  logic [WRITE_BURSTS-1:0][        15:0] write_ticket;
  logic [WRITE_BURSTS-1:0][AXI_ID_W-1:0] write_burst_id;
  logic [WRITE_BURSTS-1:0]               write_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_next_alloc    <= '0;
      read_next_release  <= '0;
      read_busy          <= '0;
      write_next_alloc   <= '0;
      write_next_release <= '0;
      write_busy         <= '0;
    end else begin
      if (read_release_valid) begin
        read_busy[read_release_slot] <= 1'b0;
        read_next_release[read_slot_id[read_release_slot]] <=
          read_next_release[read_slot_id[read_release_slot]] + 1'b1;
      end
      if (read_alloc_valid) begin
        read_busy[read_alloc_slot]     <= 1'b1;
        read_ticket[read_alloc_slot]   <= read_next_alloc[read_alloc_id];
        read_slot_id[read_alloc_slot]  <= read_alloc_id;
        read_next_alloc[read_alloc_id] <= read_next_alloc[read_alloc_id] + 1'b1;
      end
      if (write_release_valid) begin
        write_busy[write_release_burst] <= 1'b0;
        write_next_release[write_burst_id[write_release_burst]] <=
          write_next_release[write_burst_id[write_release_burst]] + 1'b1;
      end
      if (write_alloc_valid) begin
        write_busy[write_alloc_burst]     <= 1'b1;
        write_ticket[write_alloc_burst]   <= write_next_alloc[write_alloc_id];
        write_burst_id[write_alloc_burst] <= write_alloc_id;
        write_next_alloc[write_alloc_id]  <= write_next_alloc[write_alloc_id] + 1'b1;
      end
    end
  end

  read_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) read_alloc_valid |-> !read_busy[read_alloc_slot]);

  read_release_in_id_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_release_valid |-> read_busy[read_release_slot]
      && read_ticket[read_release_slot] == read_next_release[read_slot_id[read_release_slot]]);

  write_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) write_alloc_valid |-> !write_busy[write_alloc_burst]);

  write_release_in_id_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_release_valid |-> write_busy[write_release_burst]
      && write_ticket[write_release_burst] == write_next_release[write_burst_id[write_release_burst]]);

  // every completion answers exactly one issued request, a read with the beats it asked for
  logic [TXN_COUNT-1:0]                     load_open;
  logic [TXN_COUNT-1:0]                     store_open;
  logic [TXN_COUNT-1:0]                     load_issue;
  logic [TXN_COUNT-1:0]                     store_issue;
  logic [TXN_COUNT-1:0][BEATS_PER_LINE-1:0] load_beats;
  logic                                     rsp_load;
  logic                                     rsp_store;

  always_comb begin
    load_issue  = '0;
    store_issue = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (issue_valid[b] && issue_ready[b]) begin
        if (issue_req[b].op == REQ_LOAD) begin
          load_issue[issue_req[b].txn] = 1'b1;
        end else begin
          store_issue[issue_req[b].txn] = 1'b1;
        end
      end
    end
  end

  assign rsp_load  = rsp_valid && rsp_kind == RSP_KIND_READ;
  assign rsp_store = rsp_valid && (rsp_kind == RSP_KIND_WRITE || rsp_kind == RSP_KIND_AMO);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_open  <= '0;
      store_open <= '0;
    end else begin
      load_open <= (load_open & ~((rsp_load && rsp_last) ? (TXN_COUNT'(1) << rsp_txn) : '0))
                 | load_issue;
      store_open <= (store_open & ~(rsp_store ? (TXN_COUNT'(1) << rsp_txn) : '0)) | store_issue;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (issue_valid[b] && issue_ready[b] && issue_req[b].op == REQ_LOAD) begin
        load_beats[issue_req[b].txn] <= issue_req[b].beats;
      end
    end
  end

  issue_txn_not_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((load_issue & load_open) == '0) && ((store_issue & store_open) == '0));

  completion_matches_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid |-> (rsp_load && load_open[rsp_txn]) || (rsp_store && store_open[rsp_txn]));

  read_beat_was_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_load && rsp_resp_okay |-> load_beats[rsp_txn][rsp_beat]);

  store_answer_is_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_store |-> rsp_last);

  for (genvar b = 0; b < BANKS; b++) begin : g_load_beats
    load_beats_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[b] && issue_req[b].op == REQ_LOAD |-> issue_req[b].beats != '0);
  end

  // a store goes out only with its own line in the offer register
  for (genvar b = 0; b < BANKS; b++) begin : g_offer
    store_issued_from_offer :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[b] && issue_req[b].op != REQ_LOAD |->
        offer_valid && 32'(offer_bank) == b && offer_txn == issue_req[b].txn);
  end

  offer_is_a_queue_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    offer_valid |-> queue_valid[offer_bank] && queue_op[offer_bank] != REQ_LOAD
      && queue_txn[offer_bank] == offer_txn);

  held_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(held_pop && held_count == '0) && !(held_push && !held_pop && held_count == 3'(HOLD_DEPTH)));

  // nothing lost or added on r and b
  logic [BEATS_W-1:0] read_beats_due;
  logic [BEATS_W-1:0] amo_beats_due;
  logic [BEATS_W-1:0] writes_due;
  logic               aw_take;
  logic               ar_take;
  logic               r_take;
  logic               b_take;
  logic               aw_atomic;

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign r_take = s_axi_rvalid && s_axi_rready;
  assign b_take = s_axi_bvalid && s_axi_bready;
  assign aw_atomic = s_axi_awuser[AWUSER_W-1:STREAM_ID_W] inside {WOP_FETCH_ADD, WOP_SWAP, WOP_CMP_SWAP};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_beats_due <= '0;
      amo_beats_due  <= '0;
      writes_due     <= '0;
    end else begin
      read_beats_due <= read_beats_due + (ar_take ? BEATS_W'(s_axi_arlen) + 1'b1 : '0)
                      - BEATS_W'(r_take && !amo_sent);
      amo_beats_due <= amo_beats_due + BEATS_W'(aw_take && aw_atomic) - BEATS_W'(amo_sent);
      writes_due <= writes_due + BEATS_W'(aw_take) - BEATS_W'(b_take);
    end
  end

  r_beat_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_take && !amo_sent |-> read_beats_due != '0);

  atomic_beat_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) amo_sent |-> amo_beats_due != '0);

  // r bursts are not interleaved
  logic                r_open;
  logic [AXI_ID_W-1:0] r_open_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_open <= 1'b0;
    end else if (r_take) begin
      r_open    <= !s_axi_rlast;
      r_open_id <= s_axi_rid;
    end
  end

  r_burst_not_interleaved :
  assert property (@(posedge clk) disable iff (!rst_n) r_take && r_open |-> s_axi_rid == r_open_id);

  b_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> writes_due != '0);

  // same-line order: a line entering a bank queue has no earlier handshake of the other
  // direction to the same line still short of the queues
  typedef struct packed {
    logic                   touches;
    logic [LINE_ADDR_W-1:0] low;
    logic [LINE_ADDR_W-1:0] high;
  } span_t;

  function automatic span_t burst_span(logic [AXI_ADDR_W-1:0] addr, logic [7:0] len,
                                       logic [2:0] size, logic [1:0] burst, logic touches);
    span_t                  span;
    logic  [AXI_ADDR_W-1:0] bytes;
    logic  [AXI_ADDR_W-1:0] total;
    logic  [AXI_ADDR_W-1:0] start;
    // verilator lint_off UNUSEDSIGNAL
    // byte bits inside the last line are not needed
    logic  [AXI_ADDR_W-1:0] finish;
    // verilator lint_on UNUSEDSIGNAL
    bytes = AXI_ADDR_W'(1) << size;
    total = bytes * (AXI_ADDR_W'(len) + 1'b1);
    if (burst == 2'b10) begin
      start = addr & ~(total - 1'b1);
      finish = start + total - 1'b1;
      span.touches = touches && size <= 3'd5 && (len == 8'd1 || len == 8'd3 || len == 8'd7
                                                || len == 8'd15) && (addr & (bytes - 1'b1)) == '0;
    end else begin
      start = addr;
      finish = (addr & ~(bytes - 1'b1)) + total - 1'b1;
      span.touches = touches && burst == 2'b01 && size <= 3'd5
                  && finish[AXI_ADDR_W-1:PAGE_OFF_W] == addr[AXI_ADDR_W-1:PAGE_OFF_W];
    end
    span.low  = start[AXI_ADDR_W-1:LINE_OFF_W];
    span.high = finish[AXI_ADDR_W-1:LINE_OFF_W];
    return span;
  endfunction

  logic  [             31:0]       handshake_count;
  logic  [ORDER_ENTRIES-1:0]       read_pending;
  logic  [ORDER_ENTRIES-1:0]       write_pending;
  logic  [ORDER_ENTRIES-1:0][31:0] read_rank;
  logic  [ORDER_ENTRIES-1:0][31:0] write_rank;
  span_t [ORDER_ENTRIES-1:0]       read_span;
  span_t [ORDER_ENTRIES-1:0]       write_span;
  logic                            read_passes_write;
  logic                            write_passes_read;

  // a read burst's entry ends once its last line is handled: the last line sent to a bank has
  // reached the queues, a burst kept local has taken its last slot, and a wrap burst that comes
  // back to its first line has also taken the slot of that return
  logic  [ORDER_ENTRIES-1:0]       read_return_due;
  logic  [ORDER_ENTRIES-1:0]       read_bank_done;
  logic  [ORDER_ENTRIES-1:0]       read_pass_end;
  logic  [ORDER_ENTRIES-1:0]       read_local_end;
  logic  [ORDER_ENTRIES-1:0]       read_return_end;
  logic  [ORDER_ENTRIES-1:0]       read_ends;

  assign read_pass_end = (read_pass_valid && read_pass_last) ? ORDER_ENTRIES'(1) << read_pass_order
                                                             : '0;
  assign read_local_end = (read_alloc_valid && read_alloc_local && read_alloc_last)
                        ? ORDER_ENTRIES'(1) << read_alloc_order : '0;
  assign read_return_end = (read_alloc_valid && read_alloc_reuse)
                         ? ORDER_ENTRIES'(1) << read_alloc_order : '0;
  assign read_ends = read_local_end | (read_pass_end & ~read_return_due)
                   | (read_return_end & (read_bank_done | read_pass_end));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_return_due <= '0;
      read_bank_done  <= '0;
    end else begin
      read_return_due <= (read_return_due & ~read_return_end)
                       | ((read_alloc_valid && read_alloc_keep) ? ORDER_ENTRIES'(1) << read_alloc_order
                                                               : '0);
      read_bank_done <= (read_bank_done | (read_pass_end & read_return_due)) & ~read_ends;
    end
  end

  read_entry_ends_with_last_line :
  assert property (@(posedge clk) disable iff (!rst_n) read_order_done == read_ends);

  read_entry_end_is_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (read_ends & ~read_pending) == '0);

  read_local_done_ends_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_local_done_valid |-> read_ends[read_local_done_order]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handshake_count <= '0;
      read_pending    <= '0;
      write_pending   <= '0;
    end else begin
      handshake_count <= handshake_count + 32'(aw_take) + 32'(ar_take);
      read_pending <= read_pending & ~read_ends;
      if (write_pass_valid && write_pass_last) begin
        write_pending[write_pass_order] <= 1'b0;
      end
      if (aw_take) begin
        write_pending[write_order_index] <= 1'b1;
        write_rank[write_order_index] <= handshake_count;
        write_span[write_order_index] <= burst_span(
            s_axi_awaddr,
            s_axi_awlen,
            s_axi_awsize,
            s_axi_awburst,
            s_axi_awuser[AWUSER_W-1:STREAM_ID_W] < 3'(WOP_HINT)
        );
      end
      if (ar_take) begin
        read_pending[read_order_index] <= 1'b1;
        read_rank[read_order_index] <= handshake_count + 32'(aw_take);
        read_span[read_order_index] <= burst_span(
            s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, 1'b1
        );
      end
    end
  end

  always_comb begin
    read_passes_write = 1'b0;
    write_passes_read = 1'b0;
    for (int i = 0; i < ORDER_ENTRIES; i++) begin
      if (read_pass_valid && write_pending[i] && write_span[i].touches
          && write_rank[i] < read_rank[read_pass_order]
          && read_pass_line >= write_span[i].low && read_pass_line <= write_span[i].high) begin
        read_passes_write = 1'b1;
      end
      if (write_pass_valid && !write_pass_local && read_pending[i] && read_span[i].touches
          && read_rank[i] < write_rank[write_pass_order]
          && write_pass_line >= read_span[i].low && write_pass_line <= read_span[i].high) begin
        write_passes_read = 1'b1;
      end
    end
  end

  read_after_earlier_write :
  assert property (@(posedge clk) disable iff (!rst_n) !read_passes_write);

  write_after_earlier_read :
  assert property (@(posedge clk) disable iff (!rst_n) !write_passes_read);

  read_entry_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_pass_valid |-> read_pending[read_pass_order]);

  write_entry_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_pass_valid |-> write_pending[write_pass_order]);

  read_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> !read_pending[read_order_index]);

  write_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_take |-> !write_pending[write_order_index]);

  // every line record of a read burst carries the burst's own entry, still held by that burst,
  // and the burst's own map verdict
  logic [ORDER_W-1:0] read_burst_order;
  logic [       31:0] read_burst_rank;
  logic               read_burst_local;
  logic [        1:0] read_burst_resp;

  always_ff @(posedge clk) begin
    if (read_alloc_valid && read_alloc_first) begin
      read_burst_order <= read_alloc_order;
      read_burst_rank  <= read_rank[read_alloc_order];
      read_burst_local <= read_alloc_local;
      read_burst_resp  <= read_alloc_resp;
    end
  end

  read_first_line_entry_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_alloc_valid && read_alloc_first |-> read_pending[read_alloc_order]);

  read_line_of_own_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_alloc_valid && !read_alloc_first |-> read_alloc_order == read_burst_order
      && read_pending[read_alloc_order] && read_rank[read_alloc_order] == read_burst_rank);

  read_line_of_own_map_check :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_alloc_valid && !read_alloc_first |-> read_alloc_local == read_burst_local
      && read_alloc_resp == read_burst_resp);

  // the same for write lines, which reach the queues in burst order
  logic               write_in_burst;
  logic [ORDER_W-1:0] write_burst_order;
  logic [       31:0] write_burst_rank;
  logic [        1:0] write_burst_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_in_burst <= 1'b0;
    end else if (write_pass_valid) begin
      write_in_burst <= !write_pass_last;
    end
  end

  always_ff @(posedge clk) begin
    if (write_pass_valid && !write_in_burst) begin
      write_burst_order <= write_pass_order;
      write_burst_rank  <= write_rank[write_pass_order];
      write_burst_resp  <= write_pass_resp;
    end
  end

  write_line_of_own_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_pass_valid && write_in_burst |-> write_pass_order == write_burst_order
      && write_rank[write_pass_order] == write_burst_rank && write_pass_resp == write_burst_resp);

  // an open burst must never wait for a slot that only a later burst can free: while a burst is
  // open on r and its next line record waits for a slot, some slot of that burst other than
  // one it keeps must still be on its way out
  logic [READ_SLOTS-1:0][SLOT_W-1:0] read_slot_burst;
  logic [    SLOT_W-1:0]             read_open_burst;
  logic [READ_SLOTS-1:0]             read_open_slots;
  logic                              read_open_starved;

  always_ff @(posedge clk) begin
    if (read_alloc_valid) begin
      read_slot_burst[read_alloc_slot] <= read_alloc_first_slot;
    end
    if (read_pick_load) begin
      read_open_burst <= read_slot_burst[read_pick_slot];
    end
  end

  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      read_open_slots[s] = read_busy[s] && read_slot_burst[s] == read_open_burst;
    end
  end

  assign read_open_starved = read_burst_open && read_split_valid && !read_alloc_first
                          && read_alloc_first_slot == read_open_burst && !read_alloc_ready
                          && read_open_slots == '0;

  read_open_burst_has_a_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !read_open_starved);

endmodule
