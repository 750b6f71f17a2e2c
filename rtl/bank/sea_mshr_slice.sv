module sea_mshr_slice
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0,
    parameter int unsigned ENTRIES    = 8,
    parameter int unsigned FILLS      = 10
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
    output logic [ENTRIES-1:0]                 entry_sent,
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
    sea_lrsp_if.bank lrsp
);

  localparam int unsigned M = ENTRIES;
  localparam int unsigned INDEX_W = (M > 1) ? $clog2(M) : 1;
  localparam int unsigned FILL_W = $clog2(FILLS);

  logic        [      M-1:0]                 valid_q;
  logic        [      M-1:0]                 sent_q;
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
  logic        [      M-1:0]                 done_now;

  logic                                      mshr_send_valid;
  logic        [INDEX_W-1:0]                 mshr_send_index;
  logic                                      prefer_victim_q;
  logic                                      pick_victim;
  logic                                      fifo_ready;
  logic                                      fifo_push;
  bank_lreq_t                                fifo_in;

  logic        [INDEX_W-1:0]                 alloc_index;

  always_comb begin
    alloc_available = 1'b0;
    alloc_index     = '0;
    for (int m = int'(M) - 1; m >= 0; m--) begin
      if (!valid_q[m]) begin
        alloc_available = 1'b1;
        alloc_index     = INDEX_W'(m);
      end
    end
  end

  // incoming responses and grant data, matched on index and generation. a response counts
  // only while its request is out with no answer, and a beat only while its grant can still
  // bring it; anything else is dropped without touching an entry
  assign rsp_index = lrsp.rsp.tag.index[INDEX_W-1:0];
  assign data_index = lrsp.data_tag.index[INDEX_W-1:0];
  assign rsp_waiting = 32'(lrsp.rsp.tag.index) < M && valid_q[rsp_index]
                       && gen_q[rsp_index] == lrsp.rsp.tag.gen && sent_q[rsp_index]
                       && !granted_q[rsp_index];
  assign rsp_fits = !is_grant || lrsp.rsp.with_data || op_q[rsp_index] == DREQ_UPGRADE;
  assign rsp_hit = lrsp.rsp_valid && !lrsp.rsp.tag.victim
                   && lrsp.rsp.tag.bank == BANK_IDX_W'(BANK_INDEX) && rsp_waiting && rsp_fits;
  assign data_waiting = 32'(lrsp.data_tag.index) < M && valid_q[data_index]
                        && gen_q[data_index] == lrsp.data_tag.gen && sent_q[data_index]
                        && !beats_q[data_index][lrsp.data_beat]
                        && !(granted_q[data_index] && !with_data_q[data_index])
                        && !(grant_valid && rsp_index == data_index && !lrsp.rsp.with_data);
  assign data_hit = lrsp.data_valid && !lrsp.data_tag.victim
                    && lrsp.data_tag.bank == BANK_IDX_W'(BANK_INDEX) && data_waiting;
  assign is_grant = lrsp.rsp.op == HRSP_GRANT_S || lrsp.rsp.op == HRSP_GRANT_E
                    || lrsp.rsp.op == HRSP_GRANT_M;

  assign victim_ack_index = lrsp.rsp.tag.index[VICTIM_IDX_W-1:0];
  assign victim_ack_valid = lrsp.rsp_valid && lrsp.rsp.tag.victim && lrsp.rsp.op == HRSP_WB_ACK
                            && lrsp.rsp.tag.bank == BANK_IDX_W'(BANK_INDEX)
                            && 32'(lrsp.rsp.tag.index) < VICTIMS_PER_BANK
                            && lrsp.rsp.tag.gen == '0 && victim_unacked[victim_ack_index];

  assign stray_rsp = lrsp.rsp_valid && !grant_valid && !retry_valid && !victim_ack_valid;
  assign stray_data = lrsp.data_valid && !data_hit;

  assign grant_valid = rsp_hit && is_grant;
  assign grant_fill = fill_q[rsp_index];
  always_comb begin
    unique case (lrsp.rsp.op)
      HRSP_GRANT_S: grant_state = MESI_S;
      HRSP_GRANT_E: grant_state = MESI_E;
      default:      grant_state = MESI_M;
    endcase
  end

  assign retry_valid = rsp_hit && lrsp.rsp.op == HRSP_RETRY;
  assign retry_fill  = fill_q[rsp_index];
  assign event_retry = retry_valid;

  assign beat_valid  = data_hit;
  assign beat_fill   = fill_q[data_index];
  assign beat_index  = lrsp.data_beat;
  assign beat_data   = lrsp.data;
  assign beat_poison = lrsp.data_poison;

  // the entry frees once the grant and every beat it brings are in
  always_comb begin
    for (int unsigned m = 0; m < M; m++) begin
      logic       granted;
      logic       with_data;
      logic [1:0] beats;
      granted   = granted_q[m];
      with_data = with_data_q[m];
      beats     = beats_q[m];
      if (grant_valid && rsp_index == INDEX_W'(m)) begin
        granted   = 1'b1;
        with_data = lrsp.rsp.with_data;
      end
      if (data_hit && data_index == INDEX_W'(m)) beats[lrsp.data_beat] = 1'b1;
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
      granted_q   <= '0;
      with_data_q <= '0;
      beats_q     <= '0;
      gen_q       <= '0;
    end else begin
      if (grant_valid) begin
        granted_q[rsp_index]   <= 1'b1;
        with_data_q[rsp_index] <= lrsp.rsp.with_data;
      end
      if (retry_valid) sent_q[rsp_index] <= 1'b0;
      if (data_hit) beats_q[data_index][lrsp.data_beat] <= 1'b1;
      if (fifo_push && !pick_victim) sent_q[mshr_send_index] <= 1'b1;
      for (int unsigned m = 0; m < M; m++) begin
        if (done_now[m]) valid_q[m] <= 1'b0;
      end
      if (alloc_valid) begin
        valid_q[alloc_index]     <= 1'b1;
        sent_q[alloc_index]      <= 1'b0;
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

  assign entry_valid   = valid_q;
  assign entry_gen     = gen_q;
  assign entry_sent    = sent_q;
  assign entry_granted = granted_q;
  assign entry_fill    = fill_q;

  // an upgrade leaves once its shared copy is in the fill buffer
  always_comb begin
    mshr_send_valid = 1'b0;
    mshr_send_index = '0;
    for (int m = int'(M) - 1; m >= 0; m--) begin
      if (valid_q[m] && !sent_q[m] && !granted_q[m]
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
