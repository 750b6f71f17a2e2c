module sea_bias_checker
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter int unsigned BANKS      = 4,
    parameter int unsigned REQUESTERS = 7,
    parameter int unsigned OFFER_W    = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [FLIP_CONTEXTS-1:0]             busy,
    input logic [FLIP_CONTEXTS-1:0]             mark_valid,
    input logic [FLIP_CONTEXTS-1:0][PAGE_W-1:0] mark_page,
    input logic [FLIP_CONTEXTS-1:0]             mark_target,
    input logic [FLIP_CONTEXTS-1:0]             finish,
    input logic [FLIP_CONTEXTS-1:0]             context_valid,
    input logic [FLIP_CONTEXTS-1:0]             context_ready,
    input logic [FLIP_CONTEXTS-1:0]             acquire_valid,
    input logic [FLIP_CONTEXTS-1:0]             grant_ack_valid,

    // cache requests and answers
    // requests offered to the cache, taken when granted and the cache is ready
    input logic [REQUESTERS-1:0]              request,
    input logic [REQUESTERS-1:0]              grant,
    input logic [REQUESTERS-1:0][OFFER_W-1:0] offer,

    // failed pages
    input logic [FAILED_PAGES-1:0]              failed_valid,
    input logic [FAILED_PAGES-1:0][PAGE_W-1:0]  failed_page,

    input logic grant_any,
    input logic cache_ready,
    input logic answer_valid,

    // flip operations offered to the banks
    input logic [BANKS-1:0]                  bank_op_valid,
    input logic [BANKS-1:0]                  bank_op_ready,
    input logic [BANKS-1:0][LINE_ADDR_W-1:0] bank_op_line,
    input logic [BANKS-1:0]                  bank_op_host,

    // host requests waiting for the host flip context
    input logic [ HOST_SLOTS-1:0] flip_waiting,
    input logic                   host_flip_start,
    input logic [HOST_SLOT_W-1:0] host_flip_slot,
    input logic [     PAGE_W-1:0] host_flip_page
);

  localparam int unsigned COUNT_W = 3;

  logic sw_checked;
  logic [COUNT_W-1:0] in_cache;

  // the software context passed its check
  always_ff @(posedge clk) begin
    if (!rst_n || finish[CONTEXT_SW]) begin
      sw_checked <= 1'b0;
    end else if (context_valid[CONTEXT_SW] && context_ready[CONTEXT_SW]) begin
      sw_checked <= 1'b1;
    end
  end

  // requests in the three cache stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_cache <= '0;
    end else begin
      in_cache <= in_cache + COUNT_W'(grant_any && cache_ready) - COUNT_W'(answer_valid);
    end
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_offer
    sea_handshake_checker #(
        .T(logic [OFFER_W-1:0])
    ) u_offer (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (request[r]),
        .ready  (grant[r] && cache_ready),
        .payload(offer[r])
    );
  end

  // a waiting host request sees at most HOST_SLOTS - 1 other host flips start before its own
  for (genvar s = 0; s < HOST_SLOTS; s++) begin : g_waiter
    logic [3:0] passed;

    always_ff @(posedge clk) begin
      if (!rst_n || !flip_waiting[s]) passed <= '0;
      else if (host_flip_start && host_flip_slot != HOST_SLOT_W'(s) && passed != '1)
        passed <= passed + 1'b1;
    end

    host_flip_wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(passed) <= HOST_SLOTS - 1);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_op
    sea_handshake_checker #(
        .T(logic [LINE_ADDR_W:0])
    ) u_bank_op (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (bank_op_valid[b]),
        .ready  (bank_op_ready[b]),
        .payload({bank_op_host[b], bank_op_line[b]})
    );
  end

  for (genvar i = 0; i < FAILED_PAGES; i++) begin : g_failed
    for (genvar j = i + 1; j < FAILED_PAGES; j++) begin : g_pair
      failed_page_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(failed_valid[i] && failed_valid[j] && failed_page[i] == failed_page[j]));
    end
  end

  marks_follow_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mark_valid == busy);

  one_flip_per_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_valid[CONTEXT_SW] && mark_valid[CONTEXT_HOST] &&
      mark_page[CONTEXT_SW] == mark_page[CONTEXT_HOST] |-> !sw_checked);

  // the host context never waits on the other mark, so its other_marks_page is tied low
  host_flip_page_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_flip_start && !busy[CONTEXT_HOST] |->
      !(mark_valid[CONTEXT_SW] && mark_page[CONTEXT_SW] == host_flip_page));

  host_flips_to_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_valid[CONTEXT_HOST] |-> !mark_target[CONTEXT_HOST]);

  acquire_for_device_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      acquire_valid[CONTEXT_SW] |-> mark_target[CONTEXT_SW] && mark_valid[CONTEXT_SW]);

  grant_ack_for_device_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_ack_valid[CONTEXT_SW] |-> mark_target[CONTEXT_SW] && mark_valid[CONTEXT_SW]);

  no_host_acquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      !acquire_valid[CONTEXT_HOST] && !grant_ack_valid[CONTEXT_HOST]);

  every_lookup_answered :
  assert property (@(posedge clk) disable iff (!rst_n) in_cache <= 3);

  no_answer_unasked :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |-> in_cache != '0);

endmodule
