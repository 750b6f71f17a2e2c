module sea_mshr_slice
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0,
    parameter int unsigned ENTRIES    = 8,
    parameter int unsigned FILLS      = 10,
    parameter bit          DEVICE_MEM = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic                         alloc_valid,
    input  d2h_req_op_e                  alloc_op,
    input  logic        [FILL_IDX_W-1:0] alloc_fill,
    output logic                         alloc_available,

    input logic [FILLS-1:0]                  fill_local_ready,
    // an mshr's line is its fill entry's, which stays valid while the mshr is
    input logic [FILLS-1:0][LINE_ADDR_W-1:0] fill_lines,

    output logic [ENTRIES-1:0]                 entry_valid,
    output logic [ENTRIES-1:0][MSHR_GEN_W-1:0] entry_gen,
    // sent, or a device memory read on offer
    output logic [ENTRIES-1:0]                 entry_sent,
    // the request is on the link, not waiting in the queue for it
    output logic [ENTRIES-1:0]                 entry_out,
    output logic [ENTRIES-1:0]                 entry_granted,
    output logic [ENTRIES-1:0][FILL_IDX_W-1:0] entry_fill,

    // victim writebacks share the request channel
    input  logic                    victim_send_valid,
    input  logic [VICTIM_IDX_W-1:0] victim_send_index,
    input  logic [ LINE_ADDR_W-1:0] victim_send_line,
    output logic                    victim_send_taken,
    // the victim entry holds a maintenance clean
    input  logic                    victim_send_clean,
    output logic                    victim_ack_valid,
    output logic [VICTIM_IDX_W-1:0] victim_ack_index,

    // towards the fill buffer
    output logic                   grant_valid,
    output logic  [FILL_IDX_W-1:0] grant_fill,
    output mesi_e                  grant_state,
    output logic                   done_valid,
    output logic  [     FILLS-1:0] done_fills,
    output logic                   beat_valid,
    output logic  [FILL_IDX_W-1:0] beat_fill,
    output logic                   beat_index,
    output logic  [    BEAT_W-1:0] beat_data,
    output logic                   beat_poison,
    output logic                   retry_valid,
    output logic  [FILL_IDX_W-1:0] retry_fill,

    output logic event_writeback,
    output logic event_retry,

    // victim entries whose writeback is out without its WbAck
    input logic [VICTIMS_PER_BANK-1:0] victim_unacked,

    // responses and grant beats that match no outstanding request, dropped
    output logic stray_rsp,
    output logic stray_data,

    sea_lreq_if.bank lreq,
    sea_lrsp_if.bank lrsp,

    // d build: the new entry's line is in the device window, and the fill entries whose page a
    // flip holds
    input logic             alloc_device,
    input logic [FILLS-1:0] fill_marked,

    // d build: bias lookups and their answers
    output logic                   lookup_valid,
    input  logic                   lookup_ready,
    output logic [LINE_ADDR_W-1:0] lookup_line,
    output logic [ MSHR_IDX_W-1:0] lookup_mshr,
    input  logic                   answer_valid,
    input  logic [ MSHR_IDX_W-1:0] answer_mshr,
    input  logic                   answer_device,

    // d build: device memory reads and their beats
    output logic                   read_valid,
    input  logic                   read_ready,
    output logic [LINE_ADDR_W-1:0] read_line,
    output logic [ MSHR_IDX_W-1:0] read_mshr,
    input  logic                   read_beat_valid,
    output logic                   read_beat_ready,
    input  logic                   read_beat_index,
    input  logic [ MSHR_IDX_W-1:0] read_beat_mshr,
    input  logic                   read_beat_poison,
    input  logic [     BEAT_W-1:0] read_beat_data,

    output owner_e               grant_owner,
    output logic   [ENTRIES-1:0] entry_device,
    // retried and not yet sent again
    output logic   [ENTRIES-1:0] entry_resend
);

  localparam int unsigned M = ENTRIES;
  localparam int unsigned INDEX_W = (M > 1) ? $clog2(M) : 1;
  localparam int unsigned FILL_W = $clog2(FILLS);

  logic        [      M-1:0]                 valid_q;
  logic        [      M-1:0]                 sent_q;
  logic        [      M-1:0]                 out_q;
  logic        [      M-1:0]                 granted_q;
  logic        [      M-1:0]                 with_data_q;
  logic        [      M-1:0][           1:0] beats_q;
  d2h_req_op_e                               op_q            [M];
  logic        [      M-1:0][MSHR_GEN_W-1:0] gen_q;
  logic        [      M-1:0][FILL_IDX_W-1:0] fill_q;

  logic                                      rsp_hit;
  logic        [INDEX_W-1:0]                 rsp_index;
  logic                                      rsp_waiting;
  logic                                      rsp_fits;
  logic                                      data_hit;
  logic        [INDEX_W-1:0]                 data_index;
  logic                                      data_waiting;
  logic                                      is_grant;
  logic                                      state_fits;
  logic                                      retry_fits;
  logic                                      link_pop;
  logic        [INDEX_W-1:0]                 pop_index;
  logic        [      M-1:0]                 done_now;

  logic                                      mshr_send_valid;
  logic        [INDEX_W-1:0]                 mshr_send_index;
  logic                                      prefer_victim_q;
  logic                                      pick_victim;
  logic                                      fifo_ready;
  logic                                      fifo_push;
  bank_lreq_t                                fifo_in;

  logic        [INDEX_W-1:0]                 alloc_index;
  logic                                      pick_first_valid;
  logic        [INDEX_W-1:0]                 pick_first;
  logic                                      pick_other_valid;
  logic        [INDEX_W-1:0]                 pick_other;

  // bias of each entry's line: host memory and host-bias lines go to the home, device-bias
  // lines to device memory
  typedef enum logic [1:0] {
    BIAS_UNKNOWN = 2'd0,
    BIAS_ASKED   = 2'd1,
    BIAS_HOST    = 2'd2,
    BIAS_DEVICE  = 2'd3
  } bias_state_e;

  bias_state_e               bias_q              [M];
  logic        [      M-1:0] owed_q;
  logic        [      M-1:0] resend_q;
  logic        [      M-1:0] window_q;
  logic        [      M-1:0] marked;
  logic                      lookup_found;
  logic        [INDEX_W-1:0] lookup_index;
  logic                      answer_hit;
  logic        [INDEX_W-1:0] answer_index;
  logic                      read_found;
  logic        [      M-1:0] lookup_want;
  logic        [      M-1:0] read_want;
  logic                      lookup_held_q;
  logic        [INDEX_W-1:0] lookup_held_index_q;
  logic                      read_held_q;
  logic        [      M-1:0] read_offered;
  logic        [INDEX_W-1:0] read_held_index_q;
  logic        [INDEX_W-1:0] read_index;
  logic                      read_take;
  logic        [INDEX_W-1:0] read_beat_entry;
  logic                      link_beat;
  logic                      device_grant;
  logic                      link_grant;
  logic                      stage_hold_q;

  // grants and beats of either source
  logic                      grant_hit;
  logic        [INDEX_W-1:0] grant_index;
  logic                      grant_with_data;
  logic                      any_beat;
  logic        [INDEX_W-1:0] any_beat_index;
  logic                      any_beat_number;

  // free entry chosen a cycle ahead: the lowest free one, or the lowest other one when this
  // cycle allocates the one chosen. an entry freed in this cycle is chosen from the next
  always_comb begin
    logic [M-1:0] others;
    others = ~valid_q;
    others[alloc_index] = 1'b0;
    pick_first_valid = 1'b0;
    pick_first = '0;
    pick_other_valid = 1'b0;
    pick_other = '0;
    for (int m = int'(M) - 1; m >= 0; m--) begin
      if (!valid_q[m]) begin
        pick_first_valid = 1'b1;
        pick_first       = INDEX_W'(m);
      end
      if (others[m]) begin
        pick_other_valid = 1'b1;
        pick_other       = INDEX_W'(m);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_available <= 1'b0;
      alloc_index     <= '0;
    end else begin
      alloc_available <= alloc_valid ? pick_other_valid : pick_first_valid;
      alloc_index     <= alloc_valid ? pick_other : pick_first;
    end
  end

  // a request is out once the link has taken it from the queue; the egress puts it on the
  // link in the next cycle
  assign link_pop = lreq.valid && lreq.ready;
  assign pop_index = lreq.req.tag.index[INDEX_W-1:0];

  // incoming responses and grant data, matched on index and generation. a response counts
  // only while its request is out with no answer, and a beat only while its grant can still
  // bring it; anything else is dropped without touching an entry
  assign rsp_index = lrsp.rsp.tag.index[INDEX_W-1:0];
  assign data_index = lrsp.data_tag.index[INDEX_W-1:0];
  assign rsp_waiting = 32'(lrsp.rsp.tag.index) < M && valid_q[rsp_index]
                       && gen_q[rsp_index] == lrsp.rsp.tag.gen && out_q[rsp_index]
                       && !granted_q[rsp_index];

  // the grant states each request allows
  always_comb begin
    unique case (op_q[rsp_index])
      DREQ_RD_SHARED: state_fits = lrsp.rsp.op inside {HRSP_GRANT_S, HRSP_GRANT_E};
      DREQ_RD_OWN:    state_fits = lrsp.rsp.op inside {HRSP_GRANT_E, HRSP_GRANT_M};
      default:        state_fits = lrsp.rsp.op == HRSP_GRANT_M;
    endcase
  end

  // a retry after any beat of the grant, or with one, is a home fault
  assign retry_fits = beats_q[rsp_index] == '0
                      && !(lrsp.data_valid && !lrsp.data_tag.victim
                           && lrsp.data_tag.bank == lrsp.rsp.tag.bank
                           && lrsp.data_tag.index == lrsp.rsp.tag.index
                           && lrsp.data_tag.gen == lrsp.rsp.tag.gen);
  always_comb begin
    if (is_grant) begin
      rsp_fits = state_fits && (lrsp.rsp.with_data || op_q[rsp_index] == DREQ_UPGRADE);
    end else begin
      rsp_fits = lrsp.rsp.op != HRSP_RETRY || retry_fits;
    end
  end
  assign rsp_hit = lrsp.rsp_valid && !lrsp.rsp.tag.victim
                   && lrsp.rsp.tag.bank == BANK_IDX_W'(BANK_INDEX) && rsp_waiting && rsp_fits;
  assign data_waiting = 32'(lrsp.data_tag.index) < M && valid_q[data_index]
                        && gen_q[data_index] == lrsp.data_tag.gen && out_q[data_index]
                        && !beats_q[data_index][lrsp.data_beat]
                        && !(granted_q[data_index] && !with_data_q[data_index])
                        && !(link_grant && rsp_index == data_index && !lrsp.rsp.with_data);
  assign data_hit = lrsp.data_valid && !lrsp.data_tag.victim
                    && lrsp.data_tag.bank == BANK_IDX_W'(BANK_INDEX) && data_waiting;
  assign is_grant = lrsp.rsp.op == HRSP_GRANT_S || lrsp.rsp.op == HRSP_GRANT_E
                    || lrsp.rsp.op == HRSP_GRANT_M;

  // writebacks still in the queue, which no WbAck can answer yet
  logic [VICTIMS_PER_BANK-1:0] victim_queued_q;

  assign victim_ack_index = lrsp.rsp.tag.index[VICTIM_IDX_W-1:0];
  assign victim_ack_valid = lrsp.rsp_valid && lrsp.rsp.tag.victim && lrsp.rsp.op == HRSP_WB_ACK
                            && lrsp.rsp.tag.bank == BANK_IDX_W'(BANK_INDEX)
                            && 32'(lrsp.rsp.tag.index) < VICTIMS_PER_BANK
                            && lrsp.rsp.tag.gen == '0 && victim_unacked[victim_ack_index]
                            && !victim_queued_q[victim_ack_index];

  assign stray_rsp = lrsp.rsp_valid && !link_grant && !retry_valid && !victim_ack_valid;
  assign stray_data = lrsp.data_valid && !data_hit;

  // a device memory beat enters only in a cycle without a link grant or beat for the bank;
  // its beat 0 is the entry's grant, E with data
  assign link_beat = data_hit;
  assign read_beat_entry = read_beat_mshr[INDEX_W-1:0];
  assign read_take = DEVICE_MEM && read_beat_valid && !data_hit && !rsp_hit;
  assign read_beat_ready = DEVICE_MEM && !data_hit && !rsp_hit;
  assign device_grant = read_take && !read_beat_index;

  // hold new link requests while a device memory line is refused. the link path has no ready,
  // so only the answers to requests already out can keep the line waiting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_hold_q <= 1'b0;
    end else if (read_take && read_beat_index) begin
      stage_hold_q <= 1'b0;
    end else if (DEVICE_MEM && read_beat_valid && !read_beat_ready) begin
      stage_hold_q <= 1'b1;
    end
  end

  assign link_grant = rsp_hit && is_grant;
  assign grant_hit = link_grant || device_grant;
  assign grant_index = device_grant ? read_beat_entry : rsp_index;
  assign grant_with_data = device_grant || lrsp.rsp.with_data;
  assign any_beat = link_beat || read_take;
  assign any_beat_index = read_take ? read_beat_entry : data_index;
  assign any_beat_number = read_take ? read_beat_index : lrsp.data_beat;

  assign grant_valid = grant_hit;
  assign grant_fill = fill_q[grant_index];
  assign grant_owner = device_grant ? OWNER_DEVICE : OWNER_HOST;
  always_comb begin
    if (device_grant) grant_state = MESI_E;
    else begin
      unique case (lrsp.rsp.op)
        HRSP_GRANT_S: grant_state = MESI_S;
        HRSP_GRANT_E: grant_state = MESI_E;
        default:      grant_state = MESI_M;
      endcase
    end
  end

  assign retry_valid = rsp_hit && lrsp.rsp.op == HRSP_RETRY;
  assign retry_fill  = fill_q[rsp_index];
  assign event_retry = retry_valid;

  assign beat_valid  = any_beat;
  assign beat_fill   = fill_q[any_beat_index];
  assign beat_index  = any_beat_number;
  assign beat_data   = read_take ? read_beat_data : lrsp.data;
  assign beat_poison = read_take ? read_beat_poison : lrsp.data_poison;

  // the entry frees once the grant and every beat it brings are in
  always_comb begin
    for (int unsigned m = 0; m < M; m++) begin
      logic       granted;
      logic       with_data;
      logic [1:0] beats;
      granted   = granted_q[m];
      with_data = with_data_q[m];
      beats     = beats_q[m];
      if (grant_hit && grant_index == INDEX_W'(m)) begin
        granted   = 1'b1;
        with_data = grant_with_data;
      end
      if (any_beat && any_beat_index == INDEX_W'(m)) beats[any_beat_number] = 1'b1;
      done_now[m] = valid_q[m] && granted && (!with_data || beats == 2'b11);
    end
  end

  // a grant and another entry's last beat can complete two entries in one cycle
  always_comb begin
    done_fills = '0;
    for (int unsigned m = 0; m < M; m++) begin
      if (done_now[m]) done_fills[fill_q[m][FILL_W-1:0]] = 1'b1;
    end
  end

  assign done_valid = done_now != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q     <= '0;
      sent_q      <= '0;
      out_q       <= '0;
      granted_q   <= '0;
      with_data_q <= '0;
      beats_q     <= '0;
      gen_q       <= '0;
    end else begin
      if (grant_hit) begin
        granted_q[grant_index]   <= 1'b1;
        with_data_q[grant_index] <= grant_with_data;
      end
      if (retry_valid) begin
        sent_q[rsp_index] <= 1'b0;
        out_q[rsp_index]  <= 1'b0;
      end
      if (link_pop && !lreq.req.tag.victim) out_q[pop_index] <= 1'b1;
      if (any_beat) beats_q[any_beat_index][any_beat_number] <= 1'b1;
      if (fifo_push && !pick_victim) sent_q[mshr_send_index] <= 1'b1;
      if (read_valid && read_ready) sent_q[read_index] <= 1'b1;
      for (int unsigned m = 0; m < M; m++) begin
        if (done_now[m]) valid_q[m] <= 1'b0;
      end
      if (alloc_valid) begin
        valid_q[alloc_index]     <= 1'b1;
        sent_q[alloc_index]      <= 1'b0;
        out_q[alloc_index]       <= 1'b0;
        granted_q[alloc_index]   <= 1'b0;
        with_data_q[alloc_index] <= 1'b0;
        beats_q[alloc_index]     <= '0;
        gen_q[alloc_index]       <= gen_q[alloc_index] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      op_q[alloc_index]   <= alloc_op;
      fill_q[alloc_index] <= alloc_fill;
    end
  end

  // retried entries until they leave again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resend_q <= '0;
    end else begin
      if (retry_valid) resend_q[rsp_index] <= 1'b1;
      if (fifo_push && !pick_victim) resend_q[mshr_send_index] <= 1'b0;
      if (alloc_valid) resend_q[alloc_index] <= 1'b0;
    end
  end

  assign entry_resend  = resend_q;
  assign entry_valid   = valid_q;
  assign entry_gen     = gen_q;
  assign entry_sent    = sent_q | read_offered;
  assign entry_out     = out_q;
  assign entry_granted = granted_q;
  assign entry_fill    = fill_q;

  // an upgrade leaves once its shared copy is in the fill buffer
  always_comb begin
    mshr_send_valid = 1'b0;
    mshr_send_index = '0;
    for (int m = int'(M) - 1; m >= 0; m--) begin
      if (valid_q[m] && !sent_q[m] && !granted_q[m] && bias_q[m] == BIAS_HOST && !stage_hold_q
          && (!marked[m] || resend_q[m])
          && (op_q[m] != DREQ_UPGRADE || fill_local_ready[fill_q[m][FILL_W-1:0]])) begin
        mshr_send_valid = 1'b1;
        mshr_send_index = INDEX_W'(m);
      end
    end
  end

  assign pick_victim = victim_send_valid && (prefer_victim_q || !mshr_send_valid);
  assign fifo_push   = fifo_ready && (victim_send_valid || mshr_send_valid);

  always_comb begin
    fifo_in = '0;
    if (pick_victim) begin
      fifo_in.op         = victim_send_clean ? DREQ_WB_CLEAN : DREQ_DIRTY_EVICT;
      fifo_in.tag.victim = 1'b1;
      fifo_in.tag.bank   = BANK_IDX_W'(BANK_INDEX);
      fifo_in.tag.index  = MSHR_IDX_W'(victim_send_index);
      fifo_in.tag.gen    = '0;
      fifo_in.line       = victim_send_line;
    end else begin
      fifo_in.op         = op_q[mshr_send_index];
      fifo_in.tag.victim = 1'b0;
      fifo_in.tag.bank   = BANK_IDX_W'(BANK_INDEX);
      fifo_in.tag.index  = MSHR_IDX_W'(mshr_send_index);
      fifo_in.tag.gen    = gen_q[mshr_send_index];
      fifo_in.line       = fill_lines[fill_q[mshr_send_index][FILL_W-1:0]];
    end
  end

  assign victim_send_taken = fifo_push && pick_victim;
  assign event_writeback   = victim_send_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) prefer_victim_q <= 1'b0;
    else if (fifo_push) prefer_victim_q <= !pick_victim;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) victim_queued_q <= '0;
    else begin
      if (victim_send_taken) victim_queued_q[victim_send_index] <= 1'b1;
      if (link_pop && lreq.req.tag.victim) begin
        victim_queued_q[lreq.req.tag.index[VICTIM_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // bias lookups, one outstanding per entry. an unsent entry whose page a flip marks forgets
  // its bias and asks again once the mark is gone, so no miss leaves under a bias the flip
  // has changed; an answer that arrives for a forgotten lookup is dropped. a retried request
  // keeps its bias and goes again under a mark, because the flip's flush may already wait for
  // its fill, and the home answers it before the flip's BiasAcquire, which follows the flush
  for (genvar m = 0; m < M; m++) begin : g_marked
    assign marked[m] = DEVICE_MEM && fill_marked[fill_q[m][FILL_W-1:0]];
  end

  // a lookup or read offered and not yet taken stays on offer until taken, even if a flip
  // marks its page meanwhile. the answer to a lookup taken under a mark is dropped, and a read
  // on offer counts as sent, so the flip's flush waits for its fill
  always_comb begin
    lookup_found = 1'b0;
    lookup_index = '0;
    read_found   = 1'b0;
    read_index   = '0;
    for (int m = int'(M) - 1; m >= 0; m--) begin
      if (lookup_want[m]) begin
        lookup_found = 1'b1;
        lookup_index = INDEX_W'(m);
      end
      if (read_want[m]) begin
        read_found = 1'b1;
        read_index = INDEX_W'(m);
      end
    end
    if (lookup_held_q) begin
      lookup_found = 1'b1;
      lookup_index = lookup_held_index_q;
    end
    if (read_held_q) begin
      read_found = 1'b1;
      read_index = read_held_index_q;
    end
  end

  for (genvar m = 0; m < M; m++) begin : g_offered
    assign read_offered[m] = read_held_q && read_held_index_q == INDEX_W'(m);
  end

  for (genvar m = 0; m < M; m++) begin : g_want
    assign lookup_want[m] = valid_q[m] && bias_q[m] == BIAS_UNKNOWN && !owed_q[m] && !marked[m];
    assign read_want[m] = valid_q[m] && !sent_q[m] && !granted_q[m] && bias_q[m] == BIAS_DEVICE
                          && !marked[m]
                          && (op_q[m] != DREQ_UPGRADE || fill_local_ready[fill_q[m][FILL_W-1:0]]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_held_q <= 1'b0;
      read_held_q   <= 1'b0;
    end else begin
      lookup_held_q <= lookup_valid && !lookup_ready;
      read_held_q   <= read_valid && !read_ready;
    end
  end

  always_ff @(posedge clk) begin
    lookup_held_index_q <= lookup_index;
    read_held_index_q   <= read_index;
  end

  assign lookup_valid = DEVICE_MEM && lookup_found;
  assign lookup_line  = fill_lines[fill_q[lookup_index][FILL_W-1:0]];
  assign lookup_mshr  = MSHR_IDX_W'(lookup_index);
  assign answer_index = answer_mshr[INDEX_W-1:0];
  assign answer_hit   = DEVICE_MEM && answer_valid && owed_q[answer_index];

  assign read_valid   = DEVICE_MEM && read_found;
  assign read_line    = fill_lines[fill_q[read_index][FILL_W-1:0]];
  assign read_mshr    = MSHR_IDX_W'(read_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q   <= '0;
      window_q <= '0;
      for (int unsigned m = 0; m < M; m++) bias_q[m] <= BIAS_HOST;
    end else begin
      if (lookup_valid && lookup_ready) begin
        owed_q[lookup_index] <= 1'b1;
        bias_q[lookup_index] <= BIAS_ASKED;
      end
      if (answer_hit) begin
        owed_q[answer_index] <= 1'b0;
        if (bias_q[answer_index] == BIAS_ASKED) begin
          bias_q[answer_index] <= answer_device ? BIAS_DEVICE : BIAS_HOST;
        end
      end
      for (int unsigned m = 0; m < M; m++) begin
        if (valid_q[m] && window_q[m] && marked[m] && !sent_q[m] && !resend_q[m] &&
            !read_offered[m]) begin
          bias_q[m] <= BIAS_UNKNOWN;
        end
      end
      if (alloc_valid) begin
        window_q[alloc_index] <= DEVICE_MEM && alloc_device;
        bias_q[alloc_index]   <= (DEVICE_MEM && alloc_device) ? BIAS_UNKNOWN : BIAS_HOST;
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  logic [M-1:0] bias_host;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar m = 0; m < M; m++) begin : g_device
    assign entry_device[m] = bias_q[m] == BIAS_DEVICE;
    assign bias_host[m]    = bias_q[m] == BIAS_HOST;
  end

  sea_fifo #(
      .T    (bank_lreq_t),
      .DEPTH(2)
  ) u_lreq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (victim_send_valid || mshr_send_valid),
      .in_ready (fifo_ready),
      .in_data  (fifo_in),
      .out_valid(lreq.valid),
      .out_ready(lreq.ready),
      .out_data (lreq.req),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is not needed, the arbiter looks at in_ready
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

endmodule
