module sea_pf_walker
  import sea_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter int unsigned PORTS   = 4,
    parameter int unsigned BANKS   = 4,
    parameter int unsigned WALKERS = 4
) (
    input logic                clk,
    input logic                rst_n,
          sea_pf_hint_if.dst   hint  [PORTS],
          sea_pf_probe_if.src  probe [BANKS],
          sea_pf_answer_if.dst answer[BANKS],
          sea_pf_req_if.src    pf    [BANKS],
          sea_pf_use_if.dst    use_in,
          sea_pf_ctrl_if.unit  ctrl
);

  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned WALKER_W = (WALKERS > 1) ? $clog2(WALKERS) : 1;
  localparam int unsigned PF_QUEUE_DEPTH = 4;
  localparam int unsigned PF_COUNT_W = $clog2(PF_QUEUE_DEPTH + 1);

  pf_ctrl_t cfg;
  logic     enable;

  assign cfg = ctrl.fields;
  assign enable = cfg.walk_en;
  assign ctrl.latency = '0;

  function automatic logic [BANK_W-1:0] bank_of(logic [LINE_ADDR_W-1:0] line);
    return (BANKS > 1) ? line[BANK_W-1:0] : '0;
  endfunction

  // hint queue and dispatch
  logic  [      PORTS-1:0] hint_valid;
  logic  [      PORTS-1:0] hint_ready;
  logic                    head_valid;
  hint_t                   head;
  logic                    head_ready;
  logic                    hint_dropped;
  logic  [    WALKERS-1:0] walker_active;
  logic  [STREAM_ID_W-1:0] walker_stream [WALKERS];
  logic  [    WALKERS-1:0] start;
  logic                    target_valid;
  logic  [   WALKER_W-1:0] target;

  sea_pf_hint_queue #(
      .PORTS(PORTS)
  ) u_hints (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .hint      (hint),
      .head_valid(head_valid),
      .head      (head),
      .head_ready(head_ready),
      .dropped   (hint_dropped)
  );

  // the walker already on the stream, else the lowest free one
  always_comb begin
    logic matched;
    matched = 1'b0;
    target_valid = 1'b0;
    target = '0;
    for (int w = WALKERS - 1; w >= 0; w--) begin
      if (!walker_active[w]) begin
        target_valid = 1'b1;
        target = WALKER_W'(w);
      end
    end
    for (int w = 0; w < WALKERS; w++) begin
      if (walker_active[w] && walker_stream[w] == head.stream) begin
        matched = 1'b1;
        target  = WALKER_W'(w);
      end
    end
    target_valid = target_valid || matched;
  end

  assign head_ready = head_valid && enable && target_valid;

  for (genvar p = 0; p < PORTS; p++) begin : g_hint_view
    assign hint_valid[p] = hint[p].valid;
    assign hint_ready[p] = hint[p].ready;
  end

  for (genvar w = 0; w < WALKERS; w++) begin : g_start
    assign start[w] = head_ready && (target == WALKER_W'(w));
  end

  // answers: one a cycle, none in reset, while the prefetch queue has room for those in flight
  logic       [     BANKS-1:0] answer_request;
  logic       [     BANKS-1:0] answer_grant;
  logic       [    BANK_W-1:0] answer_index;
  logic                        answer_grant_valid;
  answer_t                     answer_in          [BANKS];
  logic                        room;
  logic                        a1_valid;
  answer_t                     a1_answer;
  logic                        a2_valid;
  probe_tag_t                  a2_tag;
  logic                        a2_child;
  logic                        a2_dropped;
  logic       [    ADDR_W-1:0] a2_pointer;
  logic       [PF_COUNT_W-1:0] pf_queue_count;

  assign room = (pf_queue_count <= PF_COUNT_W'(PF_QUEUE_DEPTH - 3));

  for (genvar b = 0; b < BANKS; b++) begin : g_answer
    assign answer_request[b] = answer[b].valid && room && rst_n;
    assign answer_in[b] = answer[b].answer;
    assign answer[b].ready = answer_grant[b];
  end

  sea_rr_arb #(
      .N(BANKS)
  ) u_answer_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (answer_request),
      .advance    (answer_grant_valid),
      .grant      (answer_grant),
      .grant_index(answer_index),
      .grant_valid(answer_grant_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a1_valid  <= 1'b0;
      a1_answer <= '0;
    end else begin
      a1_valid  <= answer_grant_valid;
      a1_answer <= answer_in[answer_index];
    end
  end

  // a null pointer ends a branch, an unmapped one is also counted
  always_ff @(posedge clk) begin
    logic pointer;
    logic mapped;
    pointer = a1_valid && (a1_answer.status == ANSWER_OK) && (a1_answer.word != '0);
    mapped  = in_map(a1_answer.word, cfg.host_window, cfg.dev_window);
    if (!rst_n) begin
      a2_valid   <= 1'b0;
      a2_tag     <= '0;
      a2_child   <= 1'b0;
      a2_dropped <= 1'b0;
      a2_pointer <= '0;
    end else begin
      a2_valid   <= a1_valid;
      a2_tag     <= a1_answer.tag;
      a2_child   <= pointer && mapped;
      a2_dropped <= pointer && !mapped;
      a2_pointer <= a1_answer.word[ADDR_W-1:0];
    end
  end

  // walkers
  logic   [         WALKERS-1:0] probe_valid;
  probe_t                        walker_probe   [WALKERS];
  logic   [         WALKERS-1:0] probe_grant;
  logic   [         WALKERS-1:0] answer_own;
  logic   [         WALKERS-1:0] child_accepted;
  logic   [         WALKERS-1:0] overflow;
  logic   [FRONTIER_COUNT_W-1:0] frontier_count [WALKERS];
  logic                          use_valid;
  logic   [     STREAM_ID_W-1:0] use_stream;
  logic   [     LINE_ADDR_W-1:0] use_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      use_valid  <= 1'b0;
      use_stream <= '0;
      use_line   <= '0;
    end else begin
      use_valid  <= use_in.valid;
      use_stream <= use_in.stream;
      use_line   <= use_in.line;
    end
  end

  for (genvar w = 0; w < WALKERS; w++) begin : g_walker
    sea_pf_walk #(
        .WALKER_INDEX(w)
    ) u_walk (
        .clk           (clk),
        .rst_n         (rst_n),
        .enable        (enable),
        .timeout       (cfg.walk_timeout),
        .start         (start[w]),
        .start_hint    (head),
        .active        (walker_active[w]),
        .stream        (walker_stream[w]),
        .use_valid     (use_valid),
        .use_stream    (use_stream),
        .use_line      (use_line),
        .probe_valid   (probe_valid[w]),
        .probe         (walker_probe[w]),
        .probe_grant   (probe_grant[w]),
        .answer_valid  (a2_valid && (a2_tag.walker == WALKER_IDX_W'(w))),
        .answer_tag    (a2_tag),
        .answer_child  (a2_child),
        .answer_pointer(a2_pointer),
        .answer_own    (answer_own[w]),
        .child_accepted(child_accepted[w]),
        .overflow      (overflow[w]),
        .frontier_count(frontier_count[w])
    );
  end

  // probes: round robin over walkers whose bank slot is free
  logic   [ WALKERS-1:0] probe_request;
  logic   [WALKER_W-1:0] probe_index;
  logic                  probe_grant_valid;
  logic   [   BANKS-1:0] probe_slot_valid;
  probe_t                probe_slot        [BANKS];
  logic   [   BANKS-1:0] probe_ready;

  for (genvar w = 0; w < WALKERS; w++) begin : g_probe_request
    assign probe_request[w] = probe_valid[w] && !probe_slot_valid[bank_of(walker_probe[w].line)];
  end

  sea_rr_arb #(
      .N(WALKERS)
  ) u_probe_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (probe_request),
      .advance    (probe_grant_valid),
      .grant      (probe_grant),
      .grant_index(probe_index),
      .grant_valid(probe_grant_valid)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_probe
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        probe_slot_valid[b] <= 1'b0;
        probe_slot[b]       <= '0;
      end else if (probe_grant_valid && bank_of(walker_probe[probe_index].line) == BANK_W'(b)) begin
        probe_slot_valid[b] <= 1'b1;
        probe_slot[b]       <= walker_probe[probe_index];
      end else if (probe_ready[b]) begin
        probe_slot_valid[b] <= 1'b0;
      end
    end

    assign probe[b].valid = probe_slot_valid[b];
    assign probe[b].probe = probe_slot[b];
    assign probe_ready[b] = probe[b].ready;
  end

  // prefetches of accepted children
  logic                pf_push;
  pf_req_t             pf_push_req;
  logic                pf_head_valid;
  pf_req_t             pf_head;
  logic                pf_pop;
  logic                pf_push_ready;
  logic    [BANKS-1:0] pf_slot_valid;
  pf_req_t             pf_slot       [BANKS];
  logic    [BANKS-1:0] pf_ready;

  always_comb begin
    pf_push = 1'b0;
    pf_push_req.line = a2_pointer[ADDR_W-1:LINE_OFF_W];
    pf_push_req.stream = '0;
    pf_push_req.source = PF_SRC_WALKER;
    for (int w = 0; w < WALKERS; w++) begin
      if (child_accepted[w]) begin
        pf_push = 1'b1;
        pf_push_req.stream = walker_stream[w];
      end
    end
  end

  sea_fifo #(
      .T    (pf_req_t),
      .DEPTH(PF_QUEUE_DEPTH)
  ) u_pf_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (pf_push),
      .in_ready (pf_push_ready),
      .in_data  (pf_push_req),
      .out_valid(pf_head_valid),
      .out_ready(pf_pop),
      .out_data (pf_head),
      .count    (pf_queue_count)
  );

  assign pf_pop = pf_head_valid && !pf_slot_valid[bank_of(pf_head.line)];

  for (genvar b = 0; b < BANKS; b++) begin : g_pf
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pf_slot_valid[b] <= 1'b0;
        pf_slot[b]       <= '0;
      end else if (pf_pop && bank_of(pf_head.line) == BANK_W'(b)) begin
        pf_slot_valid[b] <= 1'b1;
        pf_slot[b]       <= pf_head;
      end else if (pf_ready[b]) begin
        pf_slot_valid[b] <= 1'b0;
      end
    end

    assign pf[b].valid = pf_slot_valid[b];
    assign pf[b].req   = pf_slot[b];
    assign pf_ready[b] = pf[b].ready;
  end

  // dropped hints, pointers and frontier nodes
  always_ff @(posedge clk) begin
    logic [COUNT_INCR_W-1:0] drops;
    drops = COUNT_INCR_W'(hint_dropped) + COUNT_INCR_W'(a2_dropped && (answer_own != '0));
    for (int w = 0; w < WALKERS; w++) begin
      drops = drops + COUNT_INCR_W'(overflow[w]);
    end
    if (!rst_n) begin
      ctrl.count <= '0;
    end else begin
      ctrl.count         <= '0;
      ctrl.count.dropped <= drops;
    end
  end

endmodule
