module sea_port
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter int unsigned PORT_INDEX   = 0,
    parameter int unsigned BANKS        = 4,
    parameter int unsigned READ_SLOTS   = 32,
    parameter int unsigned WRITE_BURSTS = 32,
    parameter int unsigned STORE_SLOTS  = 32,
    parameter int unsigned QUEUE_DEPTH  = 4,
    parameter int unsigned HOLD_DEPTH   = 2,
    parameter int unsigned AMO_SLOTS    = 4
) (
    input logic    clk,
    input logic    rst_n,
    input logic    enable,
    input window_t host_window,
    input window_t dev_window,

    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic [  AWUSER_W-1:0] s_axi_awuser,

    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,

    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,

    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic [  ARUSER_W-1:0] s_axi_aruser,

    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,

    sea_req_if.src bank_req  [BANKS],
    sea_rsp_if.dst rsp,
    sea_rsp_if.dst rsp_second,

    // walker hints
    sea_pf_hint_if.src hint
);

  localparam int unsigned SLOT_W = (READ_SLOTS > 1) ? $clog2(READ_SLOTS) : 1;
  localparam int unsigned BURST_W = (WRITE_BURSTS > 1) ? $clog2(WRITE_BURSTS) : 1;
  localparam int unsigned STORE_W = (STORE_SLOTS > 1) ? $clog2(STORE_SLOTS) : 1;

  if (READ_SLOTS > (1 << TXN_W) || STORE_SLOTS > (1 << TXN_W) || WRITE_BURSTS > (1 << TXN_W))
  begin : g_bad_slots
    $error("sea_port: READ_SLOTS, STORE_SLOTS and WRITE_BURSTS must fit the request txn field");
  end
  if (AMO_SLOTS < 1 || HOLD_DEPTH < 1 || QUEUE_DEPTH < 2) begin : g_bad_depths
    $error("sea_port: AMO_SLOTS and HOLD_DEPTH must be at least 1, QUEUE_DEPTH at least 2");
  end

  // handshake order
  logic                            read_take;
  logic                            write_take;
  logic                            read_order_room;
  logic                            write_order_room;
  logic        [      ORDER_W-1:0] read_order_index;
  logic        [      ORDER_W-1:0] write_order_index;
  logic        [ORDER_ENTRIES-1:0] read_in_window;
  logic        [ORDER_ENTRIES-1:0] write_in_window;
  logic        [  LINE_ADDR_W-1:0] read_query_line;
  logic        [      ORDER_W-1:0] read_query_order;
  logic        [ORDER_ENTRIES-1:0] read_blockers;
  logic        [ORDER_ENTRIES-1:0] write_finished;
  logic        [ORDER_ENTRIES-1:0] read_clear;
  logic        [      ORDER_W-1:0] read_alloc_order;
  logic                            write_blocked;
  logic                            read_done_valid;
  logic                            read_local_done_valid;
  logic        [      ORDER_W-1:0] read_local_done_order;
  logic        [ORDER_ENTRIES-1:0] read_return_open;
  logic                            write_done_valid;

  // read side
  logic                            read_alloc_ready;
  logic        [       SLOT_W-1:0] read_alloc_slot;
  logic                            read_alloc_valid;
  logic        [     AXI_ID_W-1:0] read_alloc_id;
  logic        [   LINE_OFF_W-1:0] read_alloc_offset;
  logic        [              2:0] read_alloc_size;
  logic        [ BEAT_COUNT_W-1:0] read_alloc_beats;
  logic        [   LINE_OFF_W-1:0] read_alloc_wrap;
  logic                            read_alloc_last;
  logic                            read_alloc_first;
  logic                            read_alloc_local;
  logic                            read_alloc_keep;
  logic                            read_alloc_reuse;
  logic        [       SLOT_W-1:0] read_alloc_first_slot;
  axi_resp_e                       read_alloc_resp;
  logic                            read_line_valid;
  logic                            read_line_ready;
  read_line_t                      read_line;
  logic                            read_push_valid;
  logic                            local_issued_valid;
  // verilator lint_off UNUSEDSIGNAL
  // the line and stream are watched by the bound checker; slots fit in fewer bits than txn
  read_line_t                      read_push;
  logic        [        TXN_W-1:0] local_issued_first;
  // verilator lint_on UNUSEDSIGNAL

  // write side
  logic                            write_alloc_ready;
  logic        [      BURST_W-1:0] write_alloc_burst;
  logic                            write_alloc_valid;
  logic        [     AXI_ID_W-1:0] write_alloc_id;
  logic                            write_line_valid;
  logic                            write_line_ready;
  write_line_t                     write_line;
  logic        [   LINE_BYTES-1:0] write_line_mask;
  logic        [       LINE_W-1:0] write_line_data;

  // watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic                            read_release_valid;
  logic        [       SLOT_W-1:0] read_release_slot;
  logic                            beat_taken;
  logic                            beat_last;
  logic                            beat_wlast;
  logic                            write_release_valid;
  logic        [      BURST_W-1:0] write_release_burst;
  // verilator lint_on UNUSEDSIGNAL

  logic                            store_ready;
  logic        [      STORE_W-1:0] store_slot;
  logic                            line_valid;
  logic        [      BURST_W-1:0] line_burst;
  axi_resp_e                       line_resp;
  logic                            line_close;
  logic                            line_new;
  logic                            line_merge;
  logic                            line_merge_joined;
  logic        [      STORE_W-1:0] line_merge_slot;
  logic                            line_amo;
  logic        [     AXI_ID_W-1:0] line_amo_id;
  logic        [   LINE_OFF_W-1:0] line_amo_offset;
  logic                            line_amo_wide;

  // atomic r beats
  logic                            amo_valid;
  amo_beat_t                       amo_beat;
  logic                            local_valid;
  logic                            local_ready;
  amo_beat_t                       local_beat;
  logic                            amo_sent;

  // bank side
  logic        [        BANKS-1:0] issue_valid;
  logic        [        BANKS-1:0] issue_ready;
  bank_req_t   [        BANKS-1:0] issue_req;
  logic                            fill_valid;
  logic                            done_valid;
  logic                            rsp_valid;
  logic                            arrive_read;
  logic                            arrive_amo;
  logic                            arrive_store;
  logic                            answer_valid;
  bank_rsp_t                       answer;
  // verilator lint_off UNUSEDSIGNAL
  // the crossbar has routed the beat by its port field
  logic        [   PORT_IDX_W-1:0] answer_port;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // a write or atomic answer is always its last beat
  rsp_head_t                       rsp_payload;
  // verilator lint_on UNUSEDSIGNAL

  // the order of address handshakes is the order of the lines at the bank queues
  assign read_take = s_axi_arvalid && s_axi_arready;
  assign write_take = s_axi_awvalid && s_axi_awready;
  assign read_done_valid = read_push_valid && read_push.last && !read_return_open[read_push.order];
  assign write_done_valid = write_line_valid && write_line_ready && write_line.last;

  sea_port_order u_order (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_window          (host_window),
      .dev_window           (dev_window),
      .read_take            (read_take),
      .read_addr            (s_axi_araddr),
      .read_len             (s_axi_arlen),
      .read_size            (s_axi_arsize),
      .read_burst           (s_axi_arburst),
      .read_room            (read_order_room),
      .read_index           (read_order_index),
      .write_take           (write_take),
      .write_addr           (s_axi_awaddr),
      .write_len            (s_axi_awlen),
      .write_size           (s_axi_awsize),
      .write_burst          (s_axi_awburst),
      .write_room           (write_order_room),
      .write_index          (write_order_index),
      .read_in_window       (read_in_window),
      .write_in_window      (write_in_window),
      .read_query_line      (read_query_line),
      .read_query_order     (read_query_order),
      .read_blockers        (read_blockers),
      .write_finished       (write_finished),
      .read_clear           (read_clear),
      .write_query_order    (write_line.order),
      .write_blocked        (write_blocked),
      .read_done_valid      (read_done_valid),
      .read_done_order      (read_push.order),
      .read_local_done_valid(read_local_done_valid),
      .read_local_done_order(read_local_done_order),
      .write_done_valid     (write_done_valid),
      .write_done_order     (write_line.order)
  );

  sea_port_ar #(
      .SLOT_W(SLOT_W)
  ) u_ar (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (enable),
      .order_room        (read_order_room),
      .order_index       (read_order_index),
      .order_in_window   (read_in_window),
      .local_done_valid  (read_local_done_valid),
      .local_done_order  (read_local_done_order),
      .queued_valid      (read_push_valid && read_push.last),
      .queued_order      (read_push.order),
      .return_open       (read_return_open),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_aruser      (s_axi_aruser),
      .alloc_ready       (read_alloc_ready),
      .alloc_slot        (read_alloc_slot),
      .alloc_valid       (read_alloc_valid),
      .alloc_id          (read_alloc_id),
      .alloc_offset      (read_alloc_offset),
      .alloc_size        (read_alloc_size),
      .alloc_beats       (read_alloc_beats),
      .alloc_wrap        (read_alloc_wrap),
      .alloc_last        (read_alloc_last),
      .alloc_first       (read_alloc_first),
      .alloc_order       (read_alloc_order),
      .alloc_local       (read_alloc_local),
      .alloc_keep        (read_alloc_keep),
      .alloc_reuse       (read_alloc_reuse),
      .alloc_first_slot  (read_alloc_first_slot),
      .alloc_resp        (read_alloc_resp),
      .local_issued_valid(local_issued_valid),
      .local_issued_first(local_issued_first),
      .line_valid        (read_line_valid),
      .line_ready        (read_line_ready),
      .line_out          (read_line)
  );

  sea_port_aw #(
      .BURST_W  (BURST_W),
      .AMO_SLOTS(AMO_SLOTS)
  ) u_aw (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .order_room     (write_order_room),
      .order_index    (write_order_index),
      .order_in_window(write_in_window),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awuser   (s_axi_awuser),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .alloc_ready    (write_alloc_ready),
      .alloc_burst    (write_alloc_burst),
      .alloc_valid    (write_alloc_valid),
      .alloc_id       (write_alloc_id),
      .amo_sent       (amo_sent),
      .beat_taken     (beat_taken),
      .beat_last      (beat_last),
      .beat_wlast     (beat_wlast),
      .line_valid     (write_line_valid),
      .line_ready     (write_line_ready),
      .line_out       (write_line),
      .line_mask      (write_line_mask),
      .line_data      (write_line_data),
      .hint_valid     (hint.valid),
      .hint_ready     (hint.ready),
      .hint_descriptor(hint.descriptor),
      .hint_stream    (hint.stream)
  );

  sea_port_enq #(
      .PORT_INDEX (PORT_INDEX),
      .BANKS      (BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .HOLD_DEPTH (HOLD_DEPTH),
      .BURST_W    (BURST_W),
      .STORES     (STORE_SLOTS)
  ) u_enq (
      .clk              (clk),
      .rst_n            (rst_n),
      .read_valid       (read_line_valid),
      .read_ready       (read_line_ready),
      .read_line        (read_line),
      .read_query_line  (read_query_line),
      .read_query_order (read_query_order),
      .read_blockers    (read_blockers),
      .write_finished   (write_finished),
      .read_push_valid  (read_push_valid),
      .read_push        (read_push),
      .write_valid      (write_line_valid),
      .write_ready      (write_line_ready),
      .write_line       (write_line),
      .write_mask       (write_line_mask),
      .write_data       (write_line_data),
      .write_blocked    (write_blocked),
      .store_ready      (store_ready),
      .store_slot       (store_slot),
      .line_valid       (line_valid),
      .line_burst       (line_burst),
      .line_resp        (line_resp),
      .line_close       (line_close),
      .line_new         (line_new),
      .line_merge       (line_merge),
      .line_merge_slot  (line_merge_slot),
      .line_merge_joined(line_merge_joined),
      .line_amo         (line_amo),
      .line_amo_id      (line_amo_id),
      .line_amo_offset  (line_amo_offset),
      .line_amo_wide    (line_amo_wide),
      .local_valid      (local_valid),
      .local_ready      (local_ready),
      .local_beat       (local_beat),
      .issue_valid      (issue_valid),
      .issue_ready      (issue_ready),
      .issue_req        (issue_req)
  );

  // the crossbar takes queue heads directly
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_req[b].valid = issue_valid[b];
    assign bank_req[b].req = issue_req[b];
    assign issue_ready[b] = bank_req[b].ready;
  end

  // a response beat is written into the reorder ram as it arrives, and its head is registered
  // for the table updates a cycle later, so no response path reaches request acceptance.
  // Reorder space was taken before issue, so every beat on the first lane is taken at once. A
  // second lane carries another bank's beat in the same cycle into a two-beat queue, from
  // which the beats go on one a cycle.
  assign rsp.ready = 1'b1;

  sea_port_answer_queue u_answer_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (rsp.valid),
      .first       (rsp.rsp),
      .second_valid(rsp_second.valid),
      .second_ready(rsp_second.ready),
      .second      (rsp_second.rsp),
      .out_valid   (answer_valid),
      .out         (answer)
  );

  assign answer_port = answer.port;
  assign arrive_read = answer_valid && answer.kind == RSP_KIND_READ;
  assign arrive_amo = answer_valid && answer.kind == RSP_KIND_AMO;
  assign arrive_store = answer_valid && (answer.kind == RSP_KIND_WRITE || answer.kind == RSP_KIND_AMO);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= answer_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_valid) begin
      rsp_payload.txn  <= answer.txn;
      rsp_payload.kind <= answer.kind;
      rsp_payload.resp <= answer.resp;
      rsp_payload.beat <= answer.beat;
      rsp_payload.last <= answer.last;
    end
  end

  assign fill_valid = rsp_valid && rsp_payload.kind == RSP_KIND_READ;
  assign done_valid = rsp_valid && (rsp_payload.kind == RSP_KIND_WRITE || rsp_payload.kind == RSP_KIND_AMO);

  sea_port_rrob #(
      .SLOTS    (READ_SLOTS),
      .AMO_SLOTS(AMO_SLOTS)
  ) u_rrob (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_ready       (read_alloc_ready),
      .alloc_slot        (read_alloc_slot),
      .alloc_valid       (read_alloc_valid),
      .alloc_id          (read_alloc_id),
      .alloc_offset      (read_alloc_offset),
      .alloc_size        (read_alloc_size),
      .alloc_beats       (read_alloc_beats),
      .alloc_wrap        (read_alloc_wrap),
      .alloc_last        (read_alloc_last),
      .alloc_first       (read_alloc_first),
      .alloc_order       (read_alloc_order),
      .alloc_local       (read_alloc_local),
      .alloc_keep        (read_alloc_keep),
      .alloc_reuse       (read_alloc_reuse),
      .alloc_first_slot  (read_alloc_first_slot),
      .alloc_resp        (read_alloc_resp),
      .issued_valid      (read_push_valid && read_push.last),
      .issued_slot       (SLOT_W'(read_push.first)),
      .local_issued_valid(local_issued_valid),
      .local_issued_slot (SLOT_W'(local_issued_first)),
      .burst_clear       (read_clear),
      .write_valid       (arrive_read),
      .write_slot        (SLOT_W'(answer.txn)),
      .write_beat        (answer.beat),
      .write_data        (answer.data),
      .fill_valid        (fill_valid),
      .fill_slot         (SLOT_W'(rsp_payload.txn)),
      .fill_last         (rsp_payload.last),
      .fill_resp         (rsp_payload.resp),
      .amo_valid         (amo_valid),
      .amo_beat          (amo_beat),
      .local_valid       (local_valid),
      .local_ready       (local_ready),
      .local_beat        (local_beat),
      .amo_sent          (amo_sent),
      .release_valid     (read_release_valid),
      .release_slot      (read_release_slot),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast)
  );

  sea_port_wrob #(
      .BURSTS(WRITE_BURSTS),
      .STORES(STORE_SLOTS)
  ) u_wrob (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_ready      (write_alloc_ready),
      .alloc_burst      (write_alloc_burst),
      .alloc_valid      (write_alloc_valid),
      .alloc_id         (write_alloc_id),
      .store_ready      (store_ready),
      .store_slot       (store_slot),
      .line_valid       (line_valid),
      .line_burst       (line_burst),
      .line_resp        (line_resp),
      .line_close       (line_close),
      .line_new         (line_new),
      .line_merge       (line_merge),
      .line_merge_slot  (line_merge_slot),
      .line_merge_joined(line_merge_joined),
      .line_amo         (line_amo),
      .line_amo_id      (line_amo_id),
      .line_amo_offset  (line_amo_offset),
      .line_amo_wide    (line_amo_wide),
      .lookup_valid     (arrive_store),
      .lookup_slot      (STORE_W'(answer.txn)),
      .arrive_valid     (arrive_amo),
      .arrive_slot      (STORE_W'(answer.txn)),
      .arrive_data      (answer.data),
      .done_valid       (done_valid),
      .done_slot        (STORE_W'(rsp_payload.txn)),
      .done_resp        (rsp_payload.resp),
      .amo_valid        (amo_valid),
      .amo_beat         (amo_beat),
      .release_valid    (write_release_valid),
      .release_burst    (write_release_burst),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp)
  );

endmodule
