module sea_bank_pf
  import sea_pkg::*;
  import sea_bank_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter  int unsigned MSHRS        = 8,
    parameter  int unsigned FILLS        = 10,
    parameter  int unsigned WAITS        = 16,
    localparam int unsigned WAIT_COUNT_W = $clog2(WAITS + 1),
    localparam int unsigned FILL_W       = $clog2(FILLS)
) (
    input logic clk,
    input logic rst_n,

    // the bank reads the reserve and the windows
    // verilator lint_off UNUSEDSIGNAL
    input pf_ctrl_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    sea_pf_req_if.dst    stride_pf,
    sea_pf_req_if.dst    walker_pf,
    sea_pf_probe_if.dst  probe,
    sea_pf_answer_if.src answer,
    sea_train_if.bank    train,

    // wait buffer allocation in a cycle without a port request
    input  logic                         intake_open,
    input  logic      [WAIT_COUNT_W-1:0] wait_free,
    output logic                         intake_valid,
    output bank_req_t                    intake_req,

    // mshr occupancy
    input  logic [MSHRS-1:0] mshr_valid,
    input  logic             mshr_alloc,
    output logic             pf_room,

    // s3 outcomes; the op, the entry and the probe's request are read in part, and index ports
    // are as wide as the largest configuration needs
    // verilator lint_off UNUSEDSIGNAL
    input pipe_op_t                     s3_op,
    input logic                         fill_alloc,
    input logic                         fill_alloc_upgrade,
    input logic       [ FILL_IDX_W-1:0] fill_alloc_index,
    input logic                         pf_issue,
    input logic                         pf_drop,
    input logic                         event_demand_miss,
    input logic                         event_merge,
    input logic       [      FILLS-1:0] event_merge_fill,
    input logic                         event_use,
    input logic                         event_unused,
    input logic                         install_fire,
    input logic       [   FILL_IDX_W:0] install_owner,
    input logic                         fill_perform,
    input logic       [   FILL_IDX_W:0] fill_perform_owner,
    input tag_entry_t                   event_entry,
    input logic       [LINE_ADDR_W-1:0] event_line,

    // a flagged line dropped by s6
    input logic                         s6_unused,
    input tag_entry_t                   s6_unused_entry,
    input logic       [LINE_ADDR_W-1:0] s6_unused_line,

    // fill entries
    input  logic [FILLS-1:0]                  done_fills,
    input  logic [FILLS-1:0]                  fill_settled,
    output logic [FILLS-1:0]                  fill_pf_open,
    output logic [FILLS-1:0]                  entry_prefetch,
    output logic [FILLS-1:0]                  entry_pf_src,
    output logic [FILLS-1:0][STREAM_ID_W-1:0] entry_pf_stream,

    // a probe's response from s6 or the fill path
    input logic                   answer_in_valid,
    input pipe_req_t              answer_in_req,
    input axi_resp_e              answer_in_resp,
    input logic      [LINE_W-1:0] answer_in_line
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned ANSWER_DEPTH = PROBE_ANSWER_DEPTH;
  localparam int unsigned ANSWER_COUNT_W = $clog2(ANSWER_DEPTH + 1);
  localparam int unsigned TRAIN_DEPTH = 4;
  localparam int unsigned TRAIN_COUNT_W = $clog2(TRAIN_DEPTH + 1);
  localparam int unsigned MSHR_COUNT_W = $clog2(MSHRS + 1);
  // wait entries kept for port requests
  localparam int unsigned WAIT_RESERVE = 4;

  // a probe's tag rides in the port and transaction fields, its word in the atomic offset, and
  // the source of a prefetch in amo_wide
  function automatic bank_req_t prefetch_request(pf_req_t pf_req);
    bank_req_t result;
    result          = '0;
    result.op       = REQ_PREFETCH;
    result.line     = pf_req.line;
    result.stream   = pf_req.stream;
    result.amo_wide = pf_req.source == PF_SRC_WALKER;
    result.beats    = 2'b01;
    return result;
  endfunction

  function automatic bank_req_t probe_request(probe_t probe_in);
    bank_req_t result;
    result                    = '0;
    result.op                 = REQ_PROBE;
    result.line               = probe_in.line;
    result.stream             = probe_in.stream;
    result.amo_wide           = 1'b1;
    result.amo_offset         = {probe_in.word, 3'b000};
    {result.port, result.txn} = probe_in.tag;
    result.beats              = 2'b01;
    return result;
  endfunction

  function automatic logic line_in_map(logic [LINE_ADDR_W-1:0] line, window_t host_window,
                                       window_t dev_window);
    return in_map(POINTER_W'({line, LINE_OFF_W'(0)}), host_window, dev_window);
  endfunction

  logic [CYCLE_W-1:0] cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;
  end

  // registered fields, windows and reserve
  logic    [7:0] reserve_q;
  window_t       host_window_q;
  window_t       dev_window_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_q     <= '0;
      host_window_q <= '0;
      dev_window_q  <= '0;
    end else begin
      reserve_q     <= cfg.reserve;
      host_window_q <= cfg.host_window;
      dev_window_q  <= cfg.dev_window;
    end
  end

  // intake: probes, then walker and stride prefetches, only while port requests leave a wait
  // entry unused and enough stay free for them
  logic      [  WAIT_COUNT_W-1:0] wait_free_q;
  logic      [ANSWER_COUNT_W-1:0] probes_out_q;
  logic                           intake_allowed;
  logic                           probe_room;
  logic                           take_probe;
  logic                           take_walker;
  logic                           take_stride;
  logic                           pick_probe;
  logic                           pick_walker;
  logic                           pick_stride;
  bank_req_t                      picked;
  logic                           picked_mapped;
  logic                           intake_drop;
  logic                           drop_answer;
  logic                           answer_pop;

  // requests enter through registers, so their readies leave from flops and the intake
  // decision starts from flops
  logic                           probe_valid;
  probe_t                         probe_head;
  logic                           walker_valid;
  pf_req_t                        walker_head;
  logic                           stride_valid;
  pf_req_t                        stride_head;

  sea_bank_skid #(
      .T(probe_t)
  ) u_probe_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (probe.valid),
      .in_ready (probe.ready),
      .in_data  (probe.probe),
      .out_valid(probe_valid),
      .out_ready(take_probe),
      .out_data (probe_head)
  );

  sea_bank_skid #(
      .T(pf_req_t)
  ) u_walker_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walker_pf.valid),
      .in_ready (walker_pf.ready),
      .in_data  (walker_pf.req),
      .out_valid(walker_valid),
      .out_ready(take_walker),
      .out_data (walker_head)
  );

  sea_bank_skid #(
      .T(pf_req_t)
  ) u_stride_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stride_pf.valid),
      .in_ready (stride_pf.ready),
      .in_data  (stride_pf.req),
      .out_valid(stride_valid),
      .out_ready(take_stride),
      .out_data (stride_head)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) wait_free_q <= '0;
    else wait_free_q <= wait_free;
  end

  // the count is a cycle old and one allocation a cycle can happen meanwhile
  assign intake_allowed = intake_open && 32'(wait_free_q) > WAIT_RESERVE + 1;
  assign probe_room = 32'(probes_out_q) < ANSWER_DEPTH;

  // the pick is made from the heads alone, and the intake's open cycle only gates it
  assign pick_probe = probe_valid && probe_room;
  assign pick_walker = !pick_probe && walker_valid;
  assign pick_stride = !pick_probe && !walker_valid && stride_valid;

  assign take_probe = intake_allowed && pick_probe;
  assign take_walker = intake_allowed && pick_walker;
  assign take_stride = intake_allowed && pick_stride;

  always_comb begin
    if (pick_probe) picked = probe_request(probe_head);
    else if (pick_walker) picked = prefetch_request(walker_head);
    else picked = prefetch_request(stride_head);
  end

  assign picked_mapped = line_in_map(picked.line, host_window_q, dev_window_q);
  assign intake_valid = (take_probe || take_walker || take_stride) && picked_mapped;
  assign intake_req = picked;
  assign intake_drop = (take_probe || take_walker || take_stride) && !picked_mapped;
  assign drop_answer = take_probe && !picked_mapped;

  // every probe taken holds an answer slot until its answer leaves, so the answer queue always
  // has room for what s6, the fill path and the intake send it
  always_ff @(posedge clk) begin
    if (!rst_n) probes_out_q <= '0;
    else probes_out_q <= probes_out_q + ANSWER_COUNT_W'(take_probe) - ANSWER_COUNT_W'(answer_pop);
  end

  // room is kept by the count of probes taken; the bound checker reads the occupancy
  // verilator lint_off UNUSEDSIGNAL
  logic    [ANSWER_COUNT_W-1:0] answer_count;
  // verilator lint_on UNUSEDSIGNAL
  answer_t [               1:0] answer_in;
  logic    [               1:0] answer_push;
  answer_t                      pipe_answer;
  answer_t                      unmapped_answer;

  always_comb begin
    logic [LINE_W/POINTER_W-1:0][POINTER_W-1:0] words;
    words = answer_in_line;
    pipe_answer = '0;
    pipe_answer.tag = {answer_in_req.port, answer_in_req.txn};
    unique case (answer_in_resp)
      RESP_OKAY: begin
        pipe_answer.status = ANSWER_OK;
        pipe_answer.word   = words[answer_in_req.amo_offset[LINE_OFF_W-1:3]];
      end
      RESP_DECERR: pipe_answer.status = ANSWER_DROPPED;
      default: pipe_answer.status = ANSWER_POISON;
    endcase
    unmapped_answer        = '0;
    unmapped_answer.tag    = probe_head.tag;
    unmapped_answer.status = ANSWER_DROPPED;
  end

  assign answer_push = {answer_in_valid, drop_answer};
  assign answer_in   = {pipe_answer, unmapped_answer};
  assign answer_pop  = answer.valid && answer.ready;

  sea_bank_merge_fifo #(
      .T     (answer_t),
      .DEPTH (ANSWER_DEPTH),
      .INPUTS(2)
  ) u_answers (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (answer_push),
      .in_data  (answer_in),
      .out_valid(answer.valid),
      .out_ready(answer.ready),
      .out_data (answer.answer),
      .count    (answer_count)
  );

  // mshr reserve from a registered count; the allocation of the cycle before is not in it yet
  logic [MSHR_COUNT_W-1:0] mshr_free_q;
  logic                    mshr_alloc_q;

  always_ff @(posedge clk) begin
    logic [MSHR_COUNT_W-1:0] free;
    free = '0;
    for (int unsigned m = 0; m < MSHRS; m++) free = free + MSHR_COUNT_W'(!mshr_valid[m]);
    if (!rst_n) begin
      mshr_free_q  <= '0;
      mshr_alloc_q <= 1'b0;
    end else begin
      mshr_free_q  <= free;
      mshr_alloc_q <= mshr_alloc;
    end
  end

  assign pf_room = 32'(mshr_free_q) > 32'(reserve_q) + 32'(mshr_alloc_q);

  // fill entries: who allocated them, when, and whether a demand joined a prefetch one
  logic [  FILLS-1:0]                  prefetch_q;
  logic [  FILLS-1:0]                  merged_q;
  logic [  FILLS-1:0]                  source_q;
  logic [  FILLS-1:0][STREAM_ID_W-1:0] stream_q;
  logic [  FILLS-1:0][    CYCLE_W-1:0] start_q;
  logic                                alloc_prefetch;
  logic                                late;
  logic [  FILLS-1:0]                  late_fill;
  logic [  FILLS-1:0]                  late_pending_q;
  logic [  FILLS-1:0][    CYCLE_W-1:0] late_hidden_q;
  logic [  FILLS-1:0]                  served_q;
  logic [  FILLS-1:0]                  settled_q;
  logic [  FILLS-1:0]                  settling;
  logic [  FILLS-1:0]                  late_done;
  logic [  FILLS-1:0]                  served_now;
  logic                                late_count;
  logic [CYCLE_W-1:0]                  late_cycles;

  // the install takes the entry's flag from the cycle before, so a demand joining in the cycle
  // of the install is left to count as a use when it re-enters and hits the flagged line, and
  // one counted late in the cycle before clears the flag it installs
  assign late = event_merge && !(install_fire
                                 && event_merge_fill[install_owner[FILL_W-1:0]]
                                 && !install_owner[FILL_IDX_W]);
  assign late_fill = late ? event_merge_fill : '0;

  assign alloc_prefetch = s3_op.req.op inside {REQ_PREFETCH, REQ_PROBE} && !fill_alloc_upgrade;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch_q <= '0;
      merged_q   <= '0;
    end else begin
      merged_q <= merged_q | late_fill;
      if (fill_alloc) begin
        prefetch_q[fill_alloc_index[FILL_W-1:0]] <= alloc_prefetch;
        merged_q[fill_alloc_index[FILL_W-1:0]]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_alloc) begin
      source_q[fill_alloc_index[FILL_W-1:0]] <= s3_op.req.amo_wide;
      stream_q[fill_alloc_index[FILL_W-1:0]] <= s3_op.req.stream;
      start_q[fill_alloc_index[FILL_W-1:0]]  <= cycle_q;
    end
  end

  // a late demand is counted once its entry settles, and only if the line reached a demand
  // waiter or the cache first. an entry whose copy a snoop took settles unserved, and the demand
  // counts again as it misses on re-entry
  always_comb begin
    served_now = '0;
    for (int unsigned f = 0; f < FILLS; f++) begin
      if (fill_perform && !fill_perform_owner[FILL_IDX_W]
          && fill_perform_owner[FILL_W-1:0] == FILL_W'(f)) begin
        served_now[f] = 1'b1;
      end
      if (install_fire && !install_owner[FILL_IDX_W]
          && install_owner[FILL_W-1:0] == FILL_W'(f)) begin
        served_now[f] = 1'b1;
      end
    end
  end

  assign settling  = fill_settled & ~settled_q;
  assign late_done = settling & late_pending_q & served_q;

  always_comb begin
    late_count  = late_done != '0;
    late_cycles = '0;
    for (int unsigned f = 0; f < FILLS; f++) begin
      if (late_done[f]) late_cycles = late_hidden_q[f];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_pending_q <= '0;
      served_q       <= '0;
      settled_q      <= '0;
    end else begin
      settled_q      <= fill_settled;
      late_pending_q <= (late_pending_q & ~settling) | late_fill;
      served_q       <= served_q | served_now;
      if (fill_alloc) begin
        late_pending_q[fill_alloc_index[FILL_W-1:0]] <= 1'b0;
        served_q[fill_alloc_index[FILL_W-1:0]]       <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < FILLS; f++) begin
      if (late_fill[f]) late_hidden_q[f] <= cycle_q - start_q[f];
    end
  end

  assign fill_pf_open    = prefetch_q & ~merged_q & ~fill_settled;
  assign entry_prefetch  = prefetch_q & ~merged_q & ~late_fill;
  assign entry_pf_src    = source_q;
  assign entry_pf_stream = stream_q;

  // completed fills: demand latency samples, and the average fill latency of prefetches that a
  // first use reports as hidden. completions come from the link response, so they and their
  // cycle are registered before the average
  logic [  FILLS-1:0] done_fills_q;
  logic [CYCLE_W-1:0] done_cycle_q;
  logic               done_found;
  logic [ FILL_W-1:0] done_index;
  logic [CYCLE_W-1:0] done_cycles;
  logic               pf_average_valid_q;
  logic [CYCLE_W+2:0] pf_average_q;

  always_ff @(posedge clk) begin
    if (!rst_n) done_fills_q <= '0;
    else done_fills_q <= done_fills;
  end

  always_ff @(posedge clk) begin
    done_cycle_q <= cycle_q;
  end

  always_comb begin
    done_found = 1'b0;
    done_index = '0;
    for (int f = int'(FILLS) - 1; f >= 0; f--) begin
      if (done_fills_q[f]) begin
        done_found = 1'b1;
        done_index = FILL_W'(f);
      end
    end
    done_cycles = done_cycle_q - start_q[done_index];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      train.latency_valid  <= 1'b0;
      train.latency_cycles <= '0;
      pf_average_valid_q   <= 1'b0;
      pf_average_q         <= '0;
    end else begin
      train.latency_valid  <= done_found && !prefetch_q[done_index];
      train.latency_cycles <= LATENCY_W'(done_cycles);
      if (done_found && prefetch_q[done_index]) begin
        pf_average_valid_q <= 1'b1;
        if (!pf_average_valid_q) pf_average_q <= {done_cycles, 3'b000};
        else
          pf_average_q <= pf_average_q + (CYCLE_W + 3)'(done_cycles)
                                        - (CYCLE_W + 3)'(pf_average_q[CYCLE_W+2:3]);
      end
    end
  end

  // s6's unused report enters through a register
  logic                         s6_unused_q;
  tag_entry_t                   s6_unused_entry_q;
  logic       [LINE_ADDR_W-1:0] s6_unused_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) s6_unused_q <= 1'b0;
    else s6_unused_q <= s6_unused;
  end

  always_ff @(posedge clk) begin
    s6_unused_entry_q <= s6_unused_entry;
    s6_unused_line_q  <= s6_unused_line;
  end

  // training events: at most three a cycle (a demand miss that evicts an unused prefetched line,
  // and a line s6 dropped) into a four-entry queue that sends one a cycle; what finds no room is
  // dropped
  train_t [2:0] event_in;
  logic [2:0] event_valid;
  logic [2:0] event_push;
  logic [TRAIN_COUNT_W-1:0] train_count;
  logic [2:0] event_lost;
  logic event_out_valid;
  train_t event_out;

  always_comb begin
    int unsigned pushed;
    event_in = '0;
    event_in[0].line = s3_op.req.line;
    event_in[0].stream = s3_op.req.stream;
    event_in[0].source = PF_SRC_STRIDE;
    event_in[0].kind = TRAIN_MISS;
    if (late) begin
      event_in[0].kind = TRAIN_MERGE;
      for (int unsigned f = 0; f < FILLS; f++) begin
        if (event_merge_fill[f]) begin
          event_in[0].source = pf_src_e'(source_q[f]);
          event_in[0].stream = stream_q[f];
        end
      end
    end else if (event_use) begin
      event_in[0].kind   = TRAIN_USE;
      event_in[0].source = event_entry.pf_src;
      event_in[0].stream = event_entry.pf_stream;
    end
    event_in[1].kind = TRAIN_UNUSED;
    event_in[1].source = event_entry.pf_src;
    event_in[1].stream = event_entry.pf_stream;
    event_in[1].line = event_line;
    event_in[2].kind = TRAIN_UNUSED;
    event_in[2].source = s6_unused_entry_q.pf_src;
    event_in[2].stream = s6_unused_entry_q.pf_stream;
    event_in[2].line = s6_unused_line_q;
    event_valid = {s6_unused_q, event_unused, event_demand_miss || late || event_use};

    // the queue sends its head every cycle, so a slot frees in each cycle it holds anything
    event_push = '0;
    event_lost = '0;
    pushed = 0;
    for (int unsigned i = 0; i < 3; i++) begin
      if (event_valid[i]) begin
        if (32'(train_count) + pushed + 1 <= TRAIN_DEPTH) begin
          event_push[i] = 1'b1;
          pushed++;
        end else begin
          event_lost[i] = 1'b1;
        end
      end
    end
  end

  sea_bank_merge_fifo #(
      .T     (train_t),
      .DEPTH (TRAIN_DEPTH),
      .INPUTS(3)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_push),
      .in_data  (event_in),
      .out_valid(event_out_valid),
      .out_ready(1'b1),
      .out_data (event_out),
      .count    (train_count)
  );

  // the queue's head leaves through a register
  always_ff @(posedge clk) begin
    if (!rst_n) train.valid <= 1'b0;
    else train.valid <= event_out_valid;
  end

  always_ff @(posedge clk) begin
    train.train <= event_out;
  end

  // the unused pulse carries one report over to the next cycle when two meet. a report from the
  // s6 register comes in the cycle after s6 held s3, so at most two meet and one is carried
  logic [1:0] unused_reports;
  logic       unused_carry_q;

  assign unused_reports = 2'(event_unused) + 2'(s6_unused_q) + 2'(unused_carry_q);

  // a late count and a first use in one cycle report the sum of their hidden cycles, held at
  // the largest value the pulse carries
  logic [CYCLE_W:0] hidden_sum;

  assign hidden_sum = (CYCLE_W + 1)'(late_count ? late_cycles : '0)
                      + (CYCLE_W + 1)'(event_use ? pf_average_q[CYCLE_W+2:3] : '0);

  // counter pulses and hidden cycles, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      train.issued        <= 1'b0;
      train.demand_miss   <= 1'b0;
      train.late          <= 1'b0;
      train.used          <= 1'b0;
      train.unused        <= 1'b0;
      train.hidden_valid  <= 1'b0;
      train.hidden_cycles <= '0;
      train.dropped       <= '0;
      unused_carry_q      <= 1'b0;
    end else begin
      train.issued        <= pf_issue;
      train.demand_miss   <= event_demand_miss;
      train.late          <= late_count;
      train.used          <= event_use;
      train.unused        <= unused_reports != '0;
      train.hidden_valid  <= late_count || event_use;
      train.hidden_cycles <= hidden_sum[CYCLE_W] ? '1 : hidden_sum[CYCLE_W-1:0];
      train.dropped       <= 3'(pf_drop) + 3'(intake_drop) + 3'($countones(event_lost));
      unused_carry_q      <= unused_reports > 2'd1;
    end
  end

endmodule
