module sea_bank_checker
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned WAYS = 8,
    parameter int unsigned MSHRS = 24,
    parameter int unsigned FILLS = 26,
    parameter int unsigned WAITS = 32,
    parameter int unsigned OWNERS = 34,
    parameter int unsigned SET_LSB = 2,
    parameter int unsigned SET_BITS = 8,
    localparam int unsigned TAG_ENTRY_W = LINE_ADDR_W - SET_LSB - SET_BITS + TAG_FLAGS_W,
    localparam int unsigned TAG_CODE_W = TAG_ENTRY_W + secded_check_bits(TAG_ENTRY_W)
) (
    input logic clk,
    input logic rst_n,

    input logic         req_valid,
    input logic         req_ready,
    input bank_req_t    req,
    input logic         rsp_valid,
    input logic         rsp_ready,
    input bank_rsp_t    rsp,
    input logic         lreq_valid,
    input logic         lreq_ready,
    input bank_lreq_t   lreq,
    input logic         snp_valid,
    input logic         snp_ready,
    input h2d_snp_t     snp,
    input logic         snprsp_valid,
    input logic         snprsp_ready,
    input bank_snprsp_t snprsp,
    input logic         snp_data_valid,
    input logic         snp_data_ready,
    input d2h_data_t    snp_data,
    input logic         wb_data_valid,
    input logic         wb_data_ready,
    input d2h_data_t    wb_data,
    input logic         lrsp_valid,
    input h2d_rsp_t     lrsp,
    input logic         lrsp_data_valid,
    input link_tag_t    lrsp_data_tag,
    input logic         sweep_done,

    input logic                                                   s3_valid,
    input logic                                                   s3_line_busy,
    input logic         [                  2:0]                   stage_valid,
    input data_cmd_t    [                  2:0]                   stage_cmd,
    input logic         [WRITE_QUEUE_DEPTH-1:0]                   queue_valid,
    input array_write_t [WRITE_QUEUE_DEPTH-1:0]                   queue_entry,
    input logic                                                   s3_stall,
    input logic                                                   s3_error,
    input logic         [             WAYS-1:0]                   s3_hits,
    input tag_entry_t   [             WAYS-1:0]                   s3_entries,
    input logic                                                   s3_hit,
    input logic         [     $clog2(WAYS)-1:0]                   s3_hit_way,
    input tag_entry_t                                             s3_hit_entry,
    input logic                                                   s3_victim_valid,
    input logic         [     $clog2(WAYS)-1:0]                   s3_victim_way,
    input tag_entry_t                                             s3_victim_entry,
    input logic                                                   s3_owner_found,
    input owner_t                                                 s3_owner,
    input logic         [            FILLS-1:0]                   s3_fill_seen,
    input logic         [ VICTIMS_PER_BANK-1:0]                   s3_victim_seen,
    input logic                                                   victim_s3_room,
    input logic                                                   s3_entry_stale,
    input logic         [            MSHRS-1:0]                   mshr_valid,
    input logic         [            MSHRS-1:0][  FILL_IDX_W-1:0] mshr_fill,
    input logic         [            MSHRS-1:0][  MSHR_GEN_W-1:0] mshr_gen,
    input logic         [            MSHRS-1:0]                   mshr_sent,
    input logic         [            MSHRS-1:0]                   mshr_granted,
    input logic                                                   grant_valid,
    input logic                                                   retry_valid,
    input logic                                                   beat_valid,
    input logic                                                   stray_rsp,
    input logic                                                   stray_data,
    input logic         [            FILLS-1:0]                   fill_valid,
    input logic         [            FILLS-1:0]                   fill_settled,
    input logic         [            FILLS-1:0]                   fill_parked,
    input logic         [            FILLS-1:0][ LINE_ADDR_W-1:0] fill_line,
    input logic         [            FILLS-1:0][$clog2(WAYS)-1:0] fill_way,
    input logic         [             WAYS-1:0]                   s3_reserved,
    input logic                                                   fill_alloc_upgrade,
    input logic         [     $clog2(WAYS)-1:0]                   fill_alloc_way,

    input logic                                        mshr_alloc,
    input logic                                        mshr_available,
    input logic                                        fill_alloc,
    input logic                                        fill_available,
    input logic      [                 FILL_IDX_W-1:0] fill_pick,
    input logic      [                 FILL_IDX_W-1:0] mshr_pick,
    input logic                                        fill_reuse,
    input logic                                        victim_alloc_s3,
    input logic                                        victim_reuse,
    input logic                                        victim_s3_available,
    input logic                                        victim_alloc_s6,
    input logic                                        victim_s6_available,
    // a wait entry taken by a port request, a prefetch or a probe, and its request
    input logic                                        port_take,
    input bank_req_t                                   take_req,
    input logic                                        wait_available,
    input logic      [                 WAIT_IDX_W-1:0] wait_index,
    input logic                                        append_valid,
    input logic      [                   FILL_IDX_W:0] append_owner,
    input logic                                        splice_valid,
    input logic      [                   FILL_IDX_W:0] splice_owner,
    input logic      [                 WAIT_IDX_W-1:0] append_index,
    input logic                                        list_append_valid,
    input logic      [                   FILL_IDX_W:0] list_append_owner,
    input logic      [                 WAIT_IDX_W-1:0] list_append_index,
    input logic                                        list_splice_valid,
    input logic      [                   FILL_IDX_W:0] list_splice_owner,
    input logic                                        owner_front_valid,
    input logic      [                   FILL_IDX_W:0] owner_front_owner,
    input logic      [                 WAIT_IDX_W-1:0] owner_front_index,
    input logic                                        pop_a,
    input logic      [                 WAIT_IDX_W-1:0] peek_a_index,
    input pipe_req_t                                   peek_a_req,
    input logic                                        pop_b,
    input logic      [                 WAIT_IDX_W-1:0] peek_b_index,
    input logic                                        snoop_retry_push,
    input logic                                        snoop_retry_room,
    input logic      [   $clog2(RSP_FIFO_DEPTH+1)-1:0] rsp_count,
    input logic      [$clog2(SNPRSP_FIFO_DEPTH+1)-1:0] snp_count,
    input logic      [$clog2(WRITE_QUEUE_DEPTH+1)-1:0] queue_count,
    input logic                                        install_valid,
    input logic                                        install_fire,
    input logic                                        s6_tag_write,
    input logic                                        s3_tag_write,
    input logic                                        s3_write_q,
    input logic                                        tag_write_s3,

    input pipe_op_t                                         s3_op,
    input logic                                             cmd_valid,
    input data_op_e                                         cmd_dop,
    input logic                                             fill_alloc_index_valid,
    input logic     [      FILL_IDX_W-1:0]                  fill_alloc_index,
    input logic     [VICTIMS_PER_BANK-1:0]                  victim_valid,
    input logic     [VICTIMS_PER_BANK-1:0][LINE_ADDR_W-1:0] victim_line,
    input logic                                             s6_free,
    input logic     [      WAIT_IDX_W-1:0]                  s6_free_index,
    input logic                                             s6_replay,
    input logic     [      WAIT_IDX_W-1:0]                  s6_replay_index,
    input logic                                             fill_free,
    input logic     [      WAIT_IDX_W-1:0]                  fill_free_index,

    // line operations
    input logic                                    wait_alloc,
    input bank_req_t                               wait_alloc_req,
    input logic                                    op_valid,
    input logic                                    op_ready,
    input line_op_t                                op,
    input logic                                    op_done,
    input logic      [                  FILLS-1:0] fill_draining,
    input logic      [       VICTIMS_PER_BANK-1:0] victim_draining,
    input logic      [       VICTIMS_PER_BANK-1:0] victim_acked,
    input logic                                    victim_alloc_op,
    input logic      [           VICTIM_IDX_W-1:0] victim_alloc_index,
    input logic                                    victim_ack,
    input logic      [           VICTIM_IDX_W-1:0] victim_ack_index,
    input logic                                    ack_op_done_valid,
    input logic                                    s6_op_done_valid,
    input logic      [$clog2(OP_DONE_DEPTH+1)-1:0] op_done_count,

    // d build: device memory write dones, the fill entries a flip's mark holds, those whose
    // miss waits for the home, and the target of each flip context
    input logic                    device_done,
    input logic [VICTIM_IDX_W-1:0] device_done_victim,
    input logic [       FILLS-1:0] fill_held,
    input logic [       FILLS-1:0] fill_home_sent,
    input logic [             1:0] flip_to_host,

    // tag errors: the s2 view of both copies, the tag write port, and what s3 decides
    input logic                                             s3_load,
    input logic [LINE_ADDR_W-1:0]                           s2_line,
    input logic [            1:0][WAYS-1:0][TAG_CODE_W-1:0] s2_codes,
    input logic                                             tag_write,
    input logic [   SET_BITS-1:0]                           tag_write_set,
    input logic [       WAYS-1:0]                           tag_write_ways,
    input logic [       WAYS-1:0]                           s3_tag_ways,
    input logic                                             plru_write,
    input logic                                             setway_found,
    input logic                                             fill_snoop_found,
    input logic                                             protocol_error
);

  localparam int unsigned IDX_W = $clog2(WAITS);
  localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;
  localparam int unsigned OWN_W = $clog2(OWNERS);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a flip's line operation that meets a miss of its line which the flip's mark holds, or, on
  // a flip to host bias, one that waits for the home
  logic held_owner_of_line;
  logic home_owner_of_line;
  logic flip_pass_of_line;
  logic flip_op_in_s3;
  logic flip_op_to_host;

  always_comb begin
    held_owner_of_line = 1'b0;
    home_owner_of_line = 1'b0;
    for (int unsigned f = 0; f < FILLS; f++) begin
      if (fill_valid[f] && fill_held[f] && fill_line[f] == s3_op.req.line) begin
        held_owner_of_line = 1'b1;
      end
      if (fill_valid[f] && fill_home_sent[f] && fill_line[f] == s3_op.req.line) begin
        home_owner_of_line = 1'b1;
      end
    end
  end

  assign flip_op_in_s3 = s3_op.kind == OP_PORT && is_line_op(
      s3_op.req.op
  ) && op_src_e'(s3_op.req.port[1:0]) != OP_SRC_MAINT;
  assign flip_op_to_host = op_src_e'(s3_op.req.port[1:0]) == OP_SRC_FLIP_HOST ? flip_to_host[1]
                                                                               : flip_to_host[0];
  assign flip_pass_of_line = flip_op_in_s3
                             && (held_owner_of_line || (flip_op_to_host && home_owner_of_line));

  // handshakes: a valid stays up with its payload until taken
  assert_req_stable :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req));
  assert_rsp_stable :
  assert property (rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp));
  assert_lreq_stable :
  assert property (lreq_valid && !lreq_ready |=> lreq_valid && $stable(lreq));
  assert_snp_stable :
  assert property (snp_valid && !snp_ready |=> snp_valid && $stable(snp));
  assert_snprsp_stable :
  assert property (snprsp_valid && !snprsp_ready |=> snprsp_valid && $stable(snprsp));
  assert_snp_data_stable :
  assert property (snp_data_valid && !snp_data_ready |=> snp_data_valid && $stable(snp_data));
  assert_wb_data_stable :
  assert property (wb_data_valid && !wb_data_ready |=> wb_data_valid && $stable(wb_data));

  // the second beat of a read follows its first at once
  assert_rsp_beats_together :
  assert property (rsp_valid && rsp_ready && !rsp.last
                   |=> rsp_valid && rsp.beat && rsp.last && rsp.port == $past(
      rsp.port
  ) && rsp.txn == $past(
      rsp.txn
  ) && !$past(
      rsp.beat
  ));

  // link data beats of one line go beat zero, then beat one
  logic                  snp_data_second_q;
  logic                  wb_data_second_q;
  logic [LINK_TAG_W-1:0] snp_data_tag_q;
  logic [LINK_TAG_W-1:0] wb_data_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_data_second_q <= 1'b0;
      wb_data_second_q  <= 1'b0;
    end else begin
      if (snp_data_valid && snp_data_ready) snp_data_second_q <= !snp_data.beat;
      if (wb_data_valid && wb_data_ready) wb_data_second_q <= !wb_data.beat;
    end
  end

  always_ff @(posedge clk) begin
    if (snp_data_valid && snp_data_ready) snp_data_tag_q <= snp_data.tag;
    if (wb_data_valid && wb_data_ready) wb_data_tag_q <= wb_data.tag;
  end

  assert_snp_data_order :
  assert property (snp_data_valid |-> snp_data.kind == DDATA_SNOOP
                   && snp_data.beat == snp_data_second_q
                   && (!snp_data_second_q || snp_data.tag == snp_data_tag_q));
  assert_wb_data_order :
  assert property (wb_data_valid |-> wb_data.kind == DDATA_WRITEBACK
                   && wb_data.beat == wb_data_second_q
                   && (!wb_data_second_q || wb_data.tag == wb_data_tag_q));

  // the same-line hold followed from s2 equals a direct compare against s4 to s6 and the
  // write queue
  logic s3_line_busy_direct;

  always_comb begin
    s3_line_busy_direct = 1'b0;
    for (int unsigned s = 0; s < 3; s++) begin
      if (stage_valid[s] && stage_cmd[s].op.req.line == s3_op.req.line
          && stage_cmd[s].dop inside {DOP_LOAD, DOP_STORE, DOP_RMW, DOP_SNOOP, DOP_SCRUB}) begin
        s3_line_busy_direct = 1'b1;
      end
    end
    for (int unsigned q = 0; q < WRITE_QUEUE_DEPTH; q++) begin
      if (queue_valid[q] && queue_entry[q].line == s3_op.req.line) s3_line_busy_direct = 1'b1;
    end
  end

  assert_line_busy_tracked :
  assert property (s3_valid |-> s3_line_busy == s3_line_busy_direct);

  // nothing is accepted before the tag sweep ends
  assert_sweep_first :
  assert property (!sweep_done |-> !req_ready && !snp_ready);

  // a grant or retry is taken only by a live mshr of its generation whose request is out and
  // unanswered; any other response is dropped, changes no mshr and is reported
  logic                        rsp_names_waiting;
  logic                        data_names_sent;
  logic [          MSHR_W-1:0] rsp_mshr;
  logic [          MSHR_W-1:0] data_mshr;
  logic [VICTIMS_PER_BANK-1:0] writeback_out_q;

  assign rsp_mshr = lrsp.tag.index[MSHR_W-1:0];
  assign data_mshr = lrsp_data_tag.index[MSHR_W-1:0];
  assign rsp_names_waiting = !lrsp.tag.victim && 32'(lrsp.tag.index) < MSHRS
                             && mshr_valid[rsp_mshr] && mshr_gen[rsp_mshr] == lrsp.tag.gen
                             && mshr_sent[rsp_mshr] && !mshr_granted[rsp_mshr];
  assign data_names_sent = !lrsp_data_tag.victim && 32'(lrsp_data_tag.index) < MSHRS
                           && mshr_valid[data_mshr] && mshr_gen[data_mshr] == lrsp_data_tag.gen
                           && mshr_sent[data_mshr];

  assert_grant_matched :
  assert property (grant_valid || retry_valid |-> lrsp_valid && rsp_names_waiting);
  assert_grant_unmatched :
  assert property (lrsp_valid && !lrsp.tag.victim && !rsp_names_waiting
                   |-> stray_rsp && !grant_valid && !retry_valid);
  assert_stray_rsp_inert :
  assert property (stray_rsp |-> lrsp_valid && !grant_valid && !retry_valid && !victim_ack);
  assert_beat_unmatched :
  assert property (lrsp_data_valid && !data_names_sent |-> stray_data && !beat_valid);
  assert_stray_beat_inert :
  assert property (stray_data |-> lrsp_data_valid && !beat_valid);
  // the mshr a stray response names keeps its generation and grant state
  logic                  stray_named_q;
  logic [    MSHR_W-1:0] stray_mshr_q;
  logic [MSHR_GEN_W-1:0] stray_gen_q;
  logic                  stray_granted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stray_named_q <= 1'b0;
    else begin
      stray_named_q <= stray_rsp && !lrsp.tag.victim && 32'(lrsp.tag.index) < MSHRS
                       && mshr_valid[rsp_mshr];
    end
    stray_mshr_q    <= rsp_mshr;
    stray_gen_q     <= mshr_gen[rsp_mshr];
    stray_granted_q <= mshr_granted[rsp_mshr];
  end

  assert_stray_rsp_kept :
  assert property (stray_named_q |-> mshr_gen[stray_mshr_q] == stray_gen_q
                   && mshr_granted[stray_mshr_q] == stray_granted_q);

  // a WbAck is taken only for a writeback whose header has left the bank and has no ack yet
  always_ff @(posedge clk) begin
    if (!rst_n) writeback_out_q <= '0;
    else begin
      if (victim_ack) writeback_out_q[victim_ack_index] <= 1'b0;
      if (lreq_valid && lreq_ready && lreq.tag.victim) begin
        writeback_out_q[lreq.tag.index[VICTIM_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  assert_ack_outstanding :
  assert property (victim_ack |-> writeback_out_q[victim_ack_index]);
  assert_ack_unmatched :
  assert property (lrsp_valid && lrsp.tag.victim && (lrsp.op != HRSP_WB_ACK
                   || 32'(lrsp.tag.index) >= VICTIMS_PER_BANK
                   || !victim_valid[lrsp.tag.index[VICTIM_IDX_W-1:0]])
                   |-> stray_rsp && !victim_ack);

  // at most one mshr, and one fill entry still to install, per line
  function automatic logic mshr_duplicate(input logic [MSHRS-1:0] valid,
                                          input logic [MSHRS-1:0][LINE_ADDR_W-1:0] line);
    logic found;
    found = 1'b0;
    for (int unsigned i = 0; i < MSHRS; i++) begin
      for (int unsigned j = i + 1; j < MSHRS; j++) begin
        if (valid[i] && valid[j] && line[i] == line[j]) found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic fill_duplicate(input logic [FILLS-1:0] live,
                                          input logic [FILLS-1:0][LINE_ADDR_W-1:0] line);
    logic found;
    found = 1'b0;
    for (int unsigned i = 0; i < FILLS; i++) begin
      for (int unsigned j = i + 1; j < FILLS; j++) begin
        if (live[i] && live[j] && line[i] == line[j]) found = 1'b1;
      end
    end
    return found;
  endfunction

  // a way waiting for a fill (an upgrade's too) belongs to that fill alone until it installs
  function automatic logic way_shared(input logic [FILLS-1:0] live,
                                      input logic [FILLS-1:0][LINE_ADDR_W-1:0] line,
                                      input logic [FILLS-1:0][$clog2(WAYS)-1:0] way);
    logic found;
    found = 1'b0;
    for (int unsigned i = 0; i < FILLS; i++) begin
      for (int unsigned j = i + 1; j < FILLS; j++) begin
        if (live[i] && live[j] && way[i] == way[j] && line[i][SET_LSB+:SET_BITS] == line[j][SET_LSB+:SET_BITS])
          found = 1'b1;
      end
    end
    return found;
  endfunction

  assert_fill_way_owned :
  assert property (!way_shared(fill_valid & ~fill_settled, fill_line, fill_way));
  assert_victim_not_reserved :
  assert property (fill_alloc && !fill_alloc_upgrade |-> !s3_reserved[fill_alloc_way]);

  // an mshr keeps no line of its own: its request and held snoops use its fill entry's line
  logic [MSHRS-1:0][LINE_ADDR_W-1:0] mshr_line;
  logic [MSHRS-1:0] mshr_fill_lost;

  always_comb begin
    for (int unsigned m = 0; m < MSHRS; m++) begin
      mshr_line[m] = fill_line[mshr_fill[m][$clog2(FILLS)-1:0]];
      mshr_fill_lost[m] = mshr_valid[m] && (32'(mshr_fill[m]) >= FILLS
                                            || !fill_valid[mshr_fill[m][$clog2(FILLS)-1:0]]);
    end
  end

  assert_mshr_fill_valid :
  assert property (mshr_fill_lost == '0);
  assert_one_mshr_per_line :
  assert property (!mshr_duplicate(mshr_valid, mshr_line));
  assert_one_fill_per_line :
  assert property (!fill_duplicate(fill_valid & ~fill_settled, fill_line));

  // a snoop parked in a fill entry is answered before the entry installs its line
  assert_parked_answered :
  assert property ((fill_parked & fill_settled) == '0);

  // no line in two ways of a set
  assert_one_way_per_line :
  assert property (s3_valid && !s3_error |-> $onehot0(s3_hits));

  // s3 values precomputed in s2 against the entries and tables s3 sees
  logic [WAYS-1:0] s3_direct_hits;
  logic [FILLS-1:0] s3_fill_direct;
  logic [VICTIMS_PER_BANK-1:0] s3_victim_direct;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      s3_direct_hits[w] = s3_entries[w].state != MESI_I
                          && s3_entries[w].tag[LINE_ADDR_W-SET_LSB-SET_BITS-1:0]
                             == s3_op.req.line[LINE_ADDR_W-1:SET_LSB+SET_BITS];
    end
    for (int unsigned f = 0; f < FILLS; f++) begin
      s3_fill_direct[f] = fill_valid[f] && fill_line[f] == s3_op.req.line;
    end
    for (int unsigned v = 0; v < VICTIMS_PER_BANK; v++) begin
      s3_victim_direct[v] = victim_valid[v] && victim_line[v] == s3_op.req.line;
    end
  end

  assert_hits_direct :
  assert property (s3_valid && !s3_error |-> s3_hits == s3_direct_hits);
  assert_hit_way :
  assert property (s3_valid && !s3_error |-> s3_hit == (s3_hits != '0)
                   && (!s3_hit || s3_hits[s3_hit_way]));
  assert_hit_entry :
  assert property (s3_valid && s3_hit |-> s3_hit_entry == s3_entries[s3_hit_way]);
  assert_victim_entry :
  assert property (s3_valid && s3_victim_valid |-> s3_victim_entry == s3_entries[s3_victim_way]);
  assert_victim_unreserved :
  assert property (s3_valid && s3_victim_valid |-> !s3_reserved[s3_victim_way]);
  assert_owner_seen :
  assert property (s3_valid && s3_owner_found |-> (s3_owner.victim
                   ? s3_victim_seen[s3_owner.index[$clog2(
      VICTIMS_PER_BANK
  )-1:0]] : s3_fill_seen[s3_owner.index[$clog2(
      FILLS
  )-1:0]]));
  assert_fill_seen :
  assert property (s3_valid |-> (s3_fill_direct & ~s3_fill_seen) == '0
                   && (s3_fill_seen & fill_valid & ~s3_fill_direct) == '0);
  assert_victim_seen :
  assert property (s3_valid && !s3_entry_stale |-> (s3_victim_direct & ~s3_victim_seen) == '0
                   && (s3_victim_seen & victim_valid & ~s3_victim_direct) == '0);

  // allocations only from free entries
  assert_mshr_alloc :
  assert property (mshr_alloc |-> mshr_available && fill_alloc);
  assert_fill_alloc :
  assert property (fill_alloc && !fill_reuse |-> fill_available);
  // the free entries chosen a cycle ahead are still free
  assert_fill_pick :
  assert property (fill_available |-> !fill_valid[fill_pick[$clog2(FILLS)-1:0]]);
  assert_mshr_pick :
  assert property (mshr_available |-> !mshr_valid[mshr_pick[MSHR_W-1:0]]);
  assert_victim_alloc_s3 :
  assert property (victim_alloc_s3 && !victim_reuse |-> victim_s3_available);
  // an entry is taken again only by the head of its own list, and only with none free that s3
  // can count on
  assert_victim_reuse :
  assert property (victim_reuse |-> victim_alloc_s3 && (splice_valid || victim_alloc_op)
                                   && !victim_s3_room);
  assert_fill_reuse :
  assert property (fill_reuse |-> fill_alloc && !fill_available);
  assert_victim_alloc_s6 :
  assert property (victim_alloc_s6 |-> victim_s6_available);
  assert_wait_alloc :
  assert property (wait_alloc |-> wait_available);
  assert_wait_alloc_one :
  assert property (port_take |-> wait_alloc && wait_alloc_req == take_req);
  assert_snoop_retry_room :
  assert property (snoop_retry_push |-> snoop_retry_room);

  // queue bounds
  assert_rsp_bound :
  assert property (32'(rsp_count) <= RSP_FIFO_DEPTH);
  assert_snp_bound :
  assert property (32'(snp_count) <= SNPRSP_FIFO_DEPTH);
  assert_write_queue_bound :
  assert property (32'(queue_count) <= WRITE_QUEUE_DEPTH);

  // a fill waits at most two cycles for the data array; only an s6 tag repair, which takes
  // the tag write port the install also needs, can delay it further
  logic [1:0] install_waited_q;

  always_ff @(posedge clk) begin
    if (!rst_n) install_waited_q <= '0;
    else if (!install_valid || install_fire) install_waited_q <= '0;
    else if (install_waited_q != 2'd3) install_waited_q <= install_waited_q + 1'b1;
  end

  assert_fill_array_bound :
  assert property (install_valid && install_waited_q >= 2'd2 && !s6_tag_write |-> install_fire);

  // s3's output register holds one tag write, which leaves before the next is decided
  assert_s3_write_one :
  assert property (s3_tag_write |-> !s3_write_q || tag_write_s3);

  // wait lists stay in arrival order: each request is stamped when the port hands it over;
  // an entry joining a list must be younger than every entry in it, and an entry put back at
  // the front older than every entry in it. a flip's operation is left out both ways, since
  // it passes older requests of its line that wait to replay and they are performed after it
  logic [     31:0] arrival_q;
  logic [     31:0] stamp_q        [WAITS];
  logic [WAITS-1:0] listed_q;
  logic [WAITS-1:0] flip_entry_q;
  logic [OWN_W-1:0] member_q       [WAITS];
  logic [OWN_W-1:0] append_to;
  logic [OWN_W-1:0] front_to;
  logic [IDX_W-1:0] append_entry;
  logic [IDX_W-1:0] front_entry;
  logic             append_ordered;
  logic             front_ordered;

  assign append_to    = list_append_owner[OWN_W-1:0];
  assign front_to     = owner_front_owner[OWN_W-1:0];
  assign append_entry = list_append_index[IDX_W-1:0];
  assign front_entry  = owner_front_index[IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_q <= '0;
      listed_q  <= '0;
    end else begin
      if (wait_alloc) begin
        arrival_q <= arrival_q + 1'b1;
        stamp_q[wait_index[IDX_W-1:0]] <= arrival_q;
        flip_entry_q[wait_index[IDX_W-1:0]] <= is_line_op(
            wait_alloc_req.op
        ) && op_src_e'(wait_alloc_req.port[1:0]) != OP_SRC_MAINT;
      end
      if (pop_a) listed_q[peek_a_index[IDX_W-1:0]] <= 1'b0;
      if (pop_b) listed_q[peek_b_index[IDX_W-1:0]] <= 1'b0;
      if (list_append_valid) begin
        listed_q[append_entry] <= 1'b1;
        member_q[append_entry] <= append_to;
      end
      if (owner_front_valid) begin
        listed_q[front_entry] <= 1'b1;
        member_q[front_entry] <= front_to;
      end
      // a spliced list joins the owner appended to, behind the appended entry
      if (list_splice_valid) begin
        for (int unsigned w = 0; w < WAITS; w++) begin
          if (listed_q[w] && member_q[w] == list_splice_owner[OWN_W-1:0]) member_q[w] <= append_to;
        end
      end
    end
  end

  always_comb begin
    append_ordered = 1'b1;
    front_ordered  = 1'b1;
    for (int unsigned w = 0; w < WAITS; w++) begin
      if (listed_q[w] && member_q[w] == append_to && stamp_q[w] >= stamp_q[append_entry]
          && !flip_entry_q[w] && !flip_entry_q[append_entry]) begin
        append_ordered = 1'b0;
      end
      if (listed_q[w] && member_q[w] == front_to && stamp_q[w] <= stamp_q[front_entry]
          && !flip_entry_q[w] && !flip_entry_q[front_entry]) begin
        front_ordered = 1'b0;
      end
    end
  end

  assert_append_order :
  assert property (list_append_valid |-> append_ordered);
  assert_front_order :
  assert property (owner_front_valid |-> front_ordered);
  assert_list_matches :
  assert property (pop_a |-> listed_q[peek_a_index[IDX_W-1:0]]);

  // a waiter joins a live owner of its own line or the fill entry it allocates in the same
  // pass, never an entry that was freed after its s2 match
  localparam int unsigned FILL_W = $clog2(FILLS);
  logic                    join_live;
  logic [      FILL_W-1:0] join_fill;
  logic [VICTIM_IDX_W-1:0] join_victim;

  assign join_fill   = append_owner[FILL_W-1:0];
  assign join_victim = VICTIM_IDX_W'(append_owner - (FILL_IDX_W + 1)'(FILLS));

  always_comb begin
    if (32'(append_owner) >= FILLS) begin
      join_live = victim_valid[join_victim] && victim_line[join_victim] == s3_op.req.line;
    end else begin
      join_live = (fill_valid[join_fill] && fill_line[join_fill] == s3_op.req.line)
                  || (fill_alloc_index_valid && fill_alloc_index[FILL_W-1:0] == join_fill);
    end
  end

  assert_join_live_owner :
  assert property (append_valid |-> join_live);

  // a fill entry is allocated free, or again to a waiter of the line it holds, so no op that
  // matched it in s2 finds it holding another line
  assert_fill_alloc_own_line :
  assert property (fill_alloc_index_valid |-> !fill_valid[fill_alloc_index[FILL_W-1:0]]
                   || fill_line[fill_alloc_index[FILL_W-1:0]] == s3_op.req.line);

  // same-line requests are performed in acceptance order by s3 and by the fill path. when one
  // is performed, every older request to its line is done or has passed s3 to be performed
  logic [      WAITS-1:0] pending_q;
  logic [      WAITS-1:0] decided_q;
  logic [LINE_ADDR_W-1:0] line_q        [WAITS];
  logic                   s3_performs;
  logic                   s3_in_order;
  logic                   fill_in_order;
  logic [      IDX_W-1:0] s3_entry;
  logic [      IDX_W-1:0] fill_entry;

  assign s3_entry = s3_op.wait_index[IDX_W-1:0];
  assign fill_entry = fill_free_index[IDX_W-1:0];
  assign s3_performs = cmd_valid && s3_op.kind == OP_PORT
                       && (cmd_dop inside {DOP_LOAD, DOP_STORE, DOP_RMW, DOP_RESPOND}
                           || is_line_op(
      s3_op.req.op
  ));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      decided_q <= '0;
    end else begin
      if (s3_performs) decided_q[s3_entry] <= 1'b1;
      if (s6_replay) decided_q[s6_replay_index[IDX_W-1:0]] <= 1'b0;
      if (s6_free) pending_q[s6_free_index[IDX_W-1:0]] <= 1'b0;
      if (fill_free) pending_q[fill_entry] <= 1'b0;
      if (wait_alloc) begin
        pending_q[wait_index[IDX_W-1:0]] <= 1'b1;
        decided_q[wait_index[IDX_W-1:0]] <= 1'b0;
        line_q[wait_index[IDX_W-1:0]]    <= wait_alloc_req.line;
      end
    end
  end

  // the request fields that reach s3 and the fill path through the header rams are those the
  // entry was accepted with
  pipe_req_t accepted_q[WAITS];

  always_ff @(posedge clk) begin
    if (wait_alloc) accepted_q[wait_index[IDX_W-1:0]] <= pipe_req_of(wait_alloc_req);
  end

  assert_s3_header :
  assert property (s3_valid && s3_op.kind == OP_PORT |-> s3_op.req == accepted_q[s3_entry]);
  assert_fill_header :
  assert property (fill_free |-> peek_a_req == accepted_q[fill_entry]);

  function automatic logic older_waiting(input logic [WAITS-1:0] pending,
                                         input logic [WAITS-1:0] decided,
                                         input logic [IDX_W-1:0] entry);
    logic found;
    found = 1'b0;
    for (int unsigned w = 0; w < WAITS; w++) begin
      if (pending[w] && !decided[w] && line_q[w] == line_q[entry]
          && stamp_q[w] < stamp_q[entry]) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  assign s3_in_order   = !older_waiting(pending_q, decided_q, s3_entry);
  assign fill_in_order = !older_waiting(pending_q, decided_q, fill_entry);

  // a flip's operation goes ahead of waiters of its line that the flip holds or that wait to
  // replay
  assert_s3_line_order :
  // a prefetch discarded at s3 changes nothing and answers nobody, so it may pass a waiter
  assert property (s3_performs && s3_op.req.op != REQ_PREFETCH |-> s3_in_order || flip_op_in_s3);
  assert_fill_line_order :
  assert property (fill_free |-> fill_in_order);

  // line operations: one done per accepted operation, never more
  localparam int unsigned OPS_W = 16;
  logic [OPS_W-1:0] ops_open_q;
  logic             op_accept;

  assign op_accept = op_valid && op_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) ops_open_q <= '0;
    else ops_open_q <= ops_open_q + OPS_W'(op_accept) - OPS_W'(op_done);
  end

  assert_op_done_owed :
  assert property (op_done |-> ops_open_q != '0 || op_accept);
  assert_op_open_bound :
  assert property (32'(ops_open_q) <= WAITS + OP_DONE_DEPTH + 1);
  assert_op_kind :
  assert property (op_valid |-> op.kind != MAINT_NONE);
  assert_op_accept_sweep :
  assert property (op_accept |-> sweep_done);

  // completions go through a queue that never overflows
  assert_op_done_room :
  assert property (32'(op_done_count) + 32'(ack_op_done_valid) + 32'(s6_op_done_valid)
                   <= OP_DONE_DEPTH + 32'(op_done_count != '0));

  // a writeback's done comes with the WbAck of a victim entry that an operation made, and
  // such an entry stays until that WbAck
  logic [VICTIMS_PER_BANK-1:0] owed_q;

  // an operation's entry of a device memory line is done by its write's done instead, and
  // its done leaves at the first cycle without an operation's WbAck
  logic [VICTIMS_PER_BANK-1:0] device_owed_q;
  logic                        host_op_ack;

  assign host_op_ack = victim_ack && owed_q[victim_ack_index];

  always_ff @(posedge clk) begin
    if (!rst_n) owed_q <= '0;
    else begin
      if (victim_ack) owed_q[victim_ack_index] <= 1'b0;
      if (device_done) owed_q[device_done_victim] <= 1'b0;
      if (victim_alloc_s3) owed_q[victim_alloc_index] <= victim_alloc_op;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) device_owed_q <= '0;
    else begin
      if (ack_op_done_valid && !host_op_ack) begin
        for (int v = VICTIMS_PER_BANK - 1; v >= 0; v--) begin
          if (device_owed_q[v]) begin
            device_owed_q[v] <= 1'b0;
            break;
          end
        end
      end
      if (device_done && owed_q[device_done_victim]) device_owed_q[device_done_victim] <= 1'b1;
    end
  end

  assert_op_done_at_ack :
  assert property (ack_op_done_valid |-> host_op_ack || device_owed_q != '0);
  assert_device_op_done :
  assert property (device_owed_q != '0 && !host_op_ack |-> ack_op_done_valid);
  assert_op_ack_done :
  assert property (victim_ack && owed_q[victim_ack_index] |-> ack_op_done_valid);
  assert_owed_entry_valid :
  assert property ((owed_q & ~victim_valid) == '0);

  // an operation is performed only with no older entry of its line: a fresh or replayed one
  // meets no fill or victim entry of the line, a re-entered one only draining ones. a flip's
  // operation meets only fill entries that have settled and victim entries whose writeback is
  // acknowledged
  logic op_performs;
  logic owner_of_line;
  logic live_owner_of_line;
  logic open_owner_of_line;

  assign op_performs = cmd_valid && s3_op.kind == OP_PORT && is_line_op(s3_op.req.op);

  always_comb begin
    owner_of_line      = 1'b0;
    live_owner_of_line = 1'b0;
    open_owner_of_line = 1'b0;
    for (int unsigned f = 0; f < FILLS; f++) begin
      if (fill_valid[f] && fill_line[f] == s3_op.req.line) begin
        owner_of_line = 1'b1;
        if (!fill_draining[f]) live_owner_of_line = 1'b1;
        if (!fill_settled[f]) open_owner_of_line = 1'b1;
      end
    end
    for (int unsigned v = 0; v < VICTIMS_PER_BANK; v++) begin
      if (victim_valid[v] && victim_line[v] == s3_op.req.line) begin
        owner_of_line = 1'b1;
        if (!victim_draining[v]) live_owner_of_line = 1'b1;
        if (!victim_acked[v]) open_owner_of_line = 1'b1;
      end
    end
  end

  // except that a flip's operation passes a miss of its line that the flip's mark holds
  assert_op_no_older_owner :
  assert property (op_performs && !flip_op_in_s3 && s3_op.source != SRC_REENTRY |-> !owner_of_line);
  assert_op_reentry_owner :
  assert property (op_performs && !flip_op_in_s3 && s3_op.source == SRC_REENTRY
                   |-> !live_owner_of_line);
  assert_flip_op_open_owner :
  assert property (op_performs && flip_op_in_s3 |-> !open_owner_of_line || flip_pass_of_line);

  // a way holds an error where its stored check bits differ from those of its stored data
  logic [1:0][WAYS-1:0][TAG_CODE_W-1:0] s2_recoded;
  logic [WAYS-1:0] s2_view_errors;
  logic [WAYS-1:0] s3_view_errors;
  logic [WAYS-1:0] s3_written;
  logic [WAYS-1:0] port_to_s2_set;
  logic [WAYS-1:0] port_to_s3_set;
  logic [SET_BITS-1:0] s3_set;
  logic s3_act;

  for (genvar copy = 0; copy < 2; copy++) begin : g_recode_copy
    for (genvar w = 0; w < WAYS; w++) begin : g_recode_way
      sea_secded_enc #(
          .DATA_W(TAG_ENTRY_W)
      ) u_recode (
          .data_in (s2_codes[copy][w][TAG_ENTRY_W-1:0]),
          .code_out(s2_recoded[copy][w])
      );
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      s2_view_errors[w] = s2_codes[0][w] != s2_recoded[0][w] || s2_codes[1][w] != s2_recoded[1][w];
    end
  end

  // ways of the op's set written at the port since its s2 view, this cycle's write aside
  assign s3_set = s3_op.req.line[SET_LSB+:SET_BITS];
  assign port_to_s2_set = (tag_write && tag_write_set == s2_line[SET_LSB+:SET_BITS])
                          ? tag_write_ways : '0;
  assign port_to_s3_set = (tag_write && tag_write_set == s3_set) ? tag_write_ways : '0;
  assign s3_act = s3_valid && !s3_stall;

  always_ff @(posedge clk) begin
    if (s3_load) begin
      s3_view_errors <= s2_view_errors;
      s3_written     <= port_to_s2_set;
    end else begin
      s3_written <= s3_written | port_to_s3_set;
    end
  end

  // an op that read an error in any way of its set only joins or parks, answers a snoop from
  // a fill entry, or drops a prefetch of a line on its way, and writes no tag but the repair.
  // the repair takes every way that held an error and has not been written since, in one
  // write, unless the lowest of them has been written, and then no way
  assert_tag_error_no_decision :
  assert property (s3_act && s3_view_errors != '0 |-> !fill_alloc && !mshr_alloc
                   && !victim_alloc_s3 && !plru_write && !setway_found
                   && (!cmd_valid || (cmd_dop == DOP_SNOOP && (fill_snoop_found || protocol_error))
                       || (cmd_dop == DOP_RESPOND && s3_owner_found)));
  logic [WAYS-1:0] s3_lowest_error;
  assign s3_lowest_error = s3_view_errors & (~s3_view_errors + 1'b1);

  assert_tag_repair_read :
  assert property (s3_act && s3_view_errors != '0 && s3_tag_write
                   |-> s3_tag_ways == (s3_view_errors & ~s3_written)
                   && (s3_tag_ways & port_to_s3_set) == '0);
  assert_tag_repair_all :
  assert property (s3_act && s3_view_errors != '0
                   |-> s3_tag_write == ((s3_lowest_error & s3_written) == '0));

  // the write in s3's output register, and whether another writer has written its way since
  logic                pending_repair_q;
  logic [    WAYS-1:0] pending_overtaken_q;
  logic [SET_BITS-1:0] pending_set_q;
  logic [    WAYS-1:0] pending_ways_q;
  logic                port_to_pending;

  assign port_to_pending = s3_write_q && tag_write && !tag_write_s3
                           && tag_write_set == pending_set_q
                           && (tag_write_ways & pending_ways_q) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_repair_q    <= 1'b0;
      pending_overtaken_q <= '0;
    end else if (s3_tag_write) begin
      pending_repair_q    <= s3_view_errors != '0;
      pending_overtaken_q <= '0;
    end else if (port_to_pending) begin
      pending_overtaken_q <= pending_overtaken_q | (tag_write_ways & pending_ways_q);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_tag_write) begin
      pending_set_q  <= s3_set;
      pending_ways_q <= s3_tag_ways;
    end
  end

  // a repair never lands on a way written after its read, and an s3 write that is not a repair
  // takes one way. any other s3 write targets a hit way, which no fill reserves, or a victim
  // way, which no other fill may take before it
  assert_repair_not_overtaken :
  assert property (tag_write_s3 && pending_repair_q
                   |-> (tag_write_ways & pending_overtaken_q) == '0);
  assert_write_not_overtaken :
  assert property (port_to_pending |-> pending_repair_q);
  assert_write_one_way :
  assert property (s3_tag_write && s3_view_errors == '0 |-> $onehot(s3_tag_ways));

endmodule
