module sea_bank_data
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned BANK_INDEX = 0,
    parameter  int unsigned SETS       = 256,
    parameter  int unsigned WAYS       = 8,
    localparam int unsigned SET_W      = $clog2(SETS),
    localparam int unsigned WAY_W      = $clog2(WAYS),
    localparam int unsigned WQ_COUNT_W = $clog2(WRITE_QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic       cmd_valid,
    input data_cmd_t  cmd,
    // wide fields of the op in s4, read from the wait buffer as it left s3
    input wait_data_t payload,

    // same-line work in s4 to s6 and the write queue, matched in s2 and followed in s3
    input  logic                   s3_load,
    input  logic [LINE_ADDR_W-1:0] s2_line,
    input  logic [LINE_ADDR_W-1:0] s3_line,
    output logic                   s3_line_busy,

    // stage contents for the s3 hazard checks
    output logic         [                  2:0] stage_valid,
    output data_cmd_t    [                  2:0] stage_cmd,
    output logic         [WRITE_QUEUE_DEPTH-1:0] queue_valid,
    output array_write_t [WRITE_QUEUE_DEPTH-1:0] queue_entry,
    output logic         [       WQ_COUNT_W-1:0] queue_count,
    output logic                                 force_slot,

    // fill install
    input  logic              install_valid,
    input  logic [ SET_W-1:0] install_set,
    input  logic [ WAY_W-1:0] install_way,
    input  logic [LINE_W-1:0] install_data,
    output logic              install_fire,

    input  logic                  inject_arm,
    input  logic                  inject_double,
    input  logic [WORD_IDX_W-1:0] inject_word,
    input  logic [           6:0] inject_bit0,
    input  logic [           6:0] inject_bit1,
    output logic                  inject_applied,

    // victim line for a snoop answer, read in s5
    output logic                    victim_read_valid,
    output logic [VICTIM_IDX_W-1:0] victim_read_index,
    input  logic [      LINE_W-1:0] victim_read_data,

    // s6 results
    output logic                                                rsp_valid,
    output rsp_head_t                                           rsp,
    output logic        [          LINE_W-1:0]                  rsp_data,
    output logic                                                snoop_valid,
    output snoop_head_t                                         snoop_rsp,
    output logic        [          LINE_W-1:0]                  snoop_data,
    output logic                                                err_valid,
    output err_report_t                                         err,
    output logic                                                tag_write_valid,
    output logic        [           SET_W-1:0]                  tag_write_set,
    output logic        [           WAY_W-1:0]                  tag_write_way,
    output logic                                                unused_valid,
    output tag_entry_t                                          unused_entry,
    output logic        [     LINE_ADDR_W-1:0]                  unused_line,
    output logic                                                free_valid,
    output logic        [      WAIT_IDX_W-1:0]                  free_index,
    output logic                                                replay_valid,
    output logic        [      WAIT_IDX_W-1:0]                  replay_index,
    output logic        [     LINE_ADDR_W-1:0]                  replay_line,
    output logic                                                scrub_valid,
    output scrub_t                                              scrub,
    output logic                                                fill_copy_valid,
    output logic        [      FILL_IDX_W-1:0]                  fill_copy_index,
    output logic        [          LINE_W-1:0]                  copy_data,
    output logic                                                copy_poison,
    output logic                                                victim_data_valid,
    output logic        [    VICTIM_IDX_W-1:0]                  victim_data_index,
    output logic                                                victim_alloc_valid,
    output logic        [     LINE_ADDR_W-1:0]                  victim_alloc_line,
    input  logic                                                victim_alloc_available,
    input  logic        [    VICTIM_IDX_W-1:0]                  victim_alloc_index,
    input  logic        [VICTIMS_PER_BANK-1:0]                  victim_entry_poison,
    input  logic        [VICTIMS_PER_BANK-1:0][LINE_ADDR_W-1:0] victim_entry_line,

    // a line operation without writeback completes here
    output logic     op_done_valid,
    output op_done_t op_done
);

  logic                                                s4_valid_q;
  logic                                                s5_valid_q;
  logic                                                s6_valid_q;
  data_cmd_t                                           s4_q;
  data_cmd_t                                           s5_q;
  data_cmd_t                                           s6_q;

  logic                                                s4_uses_array;
  logic                                                array_enable;
  logic                                                array_write;
  logic         [         SET_W-1:0]                   array_set;
  logic         [         WAY_W-1:0]                   array_way;
  logic         [WORDS_PER_LINE-1:0]                   array_words;
  logic         [        LINE_W-1:0]                   array_data;
  logic         [WORDS_PER_LINE-1:0][ DATA_CODE_W-1:0] read_codes;
  wait_data_t                                          s5_payload_q;
  logic                                                victim_bypass;
  logic                                                victim_bypass_q;
  wait_data_t                                          s6_payload_q;

  logic                                                queue_push;
  array_write_t                                        queue_in;
  logic                                                queue_pop;
  logic                                                queue_head_valid;
  logic         [               1:0]                   queue_wait_q;
  logic         [               1:0]                   install_wait_q;
  logic                                                install_first;

  logic         [WORDS_PER_LINE-1:0][      WORD_W-1:0] s5_words;
  logic         [WORDS_PER_LINE-1:0][DATA_CHECK_W-1:0] s5_syndrome;
  logic         [WORDS_PER_LINE-1:0]                   s5_single;
  logic         [WORDS_PER_LINE-1:0]                   s5_double;
  logic         [        LINE_W-1:0]                   s6_data_q;
  logic         [              63:0]                   s6_old_operand_q;
  logic         [              63:0]                   s6_operand_q;
  logic         [WORDS_PER_LINE-1:0]                   s6_single_q;
  logic         [WORDS_PER_LINE-1:0]                   s6_double_q;
  logic         [WORDS_PER_LINE-1:0][DATA_CHECK_W-1:0] s6_syndrome_q;

  logic                                                s6_read;
  logic                                                s6_ue;
  logic                                                s6_ce;
  logic         [    WORD_IDX_W-1:0]                   s6_error_word;
  logic         [        LINE_W-1:0]                   alu_line;
  logic         [        LINE_W-1:0]                   alu_old;
  rsp_kind_e                                           s6_kind;
  logic                                                s6_response_op;
  logic                                                ue_dirty;
  logic                                                ue_replay;
  logic                                                s6_line_op;
  logic                                                ue_clean_op;

  // s4, s5, s6 registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= cmd_valid;
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid) s4_q <= cmd;
    if (s4_valid_q) s5_q <= s4_q;
    if (s5_valid_q) s6_q <= s5_q;
  end

  // store data of a read-modify-write, on to the merge in s6
  always_ff @(posedge clk) begin
    if (s4_valid_q && s4_q.dop == DOP_RMW) s5_payload_q <= payload;
    if (s5_valid_q && s5_q.dop == DOP_RMW) s6_payload_q <= s5_payload_q;
  end

  assign stage_valid = {s6_valid_q, s5_valid_q, s4_valid_q};
  assign stage_cmd = {s6_q, s5_q, s4_q};

  // one array port: the s4 op first, then a fill that has waited two cycles, then the write
  // queue, then any fill
  assign s4_uses_array = s4_valid_q && (s4_q.array_read || s4_q.array_write);
  assign install_first = install_valid && install_wait_q >= 2'd2 && !tag_write_valid;
  assign queue_pop = !s4_uses_array && queue_head_valid && !install_first;
  assign install_fire  = !s4_uses_array && (install_first || !queue_head_valid) && install_valid
                         && !tag_write_valid;

  always_comb begin
    array_enable = 1'b0;
    array_write  = 1'b0;
    array_set    = s4_q.set[SET_W-1:0];
    array_way    = s4_q.way[WAY_W-1:0];
    array_words  = '1;
    array_data   = payload.data;
    if (s4_uses_array) begin
      array_enable = 1'b1;
      array_write  = s4_q.array_write;
      if (s4_q.array_write) array_words = s4_q.word_enable;
    end else if (queue_pop) begin
      array_enable = 1'b1;
      array_write  = 1'b1;
      array_set    = queue_entry[0].set[SET_W-1:0];
      array_way    = queue_entry[0].way[WAY_W-1:0];
      array_data   = queue_entry[0].data;
    end else if (install_fire) begin
      array_enable = 1'b1;
      array_write  = 1'b1;
      array_set    = install_set;
      array_way    = install_way;
      array_data   = install_data;
    end
  end

  sea_data_array #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_array (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (array_enable),
      .write         (array_write),
      .set           (array_set),
      .way           (array_way),
      .word_enable   (array_words),
      .write_data    (array_data),
      .read_codes    (read_codes),
      .inject_arm    (inject_arm),
      .inject_double (inject_double),
      .inject_word   (inject_word),
      .inject_bit0   (inject_bit0),
      .inject_bit1   (inject_bit1),
      .inject_applied(inject_applied)
  );

  // a write that has waited a cycle holds s3, so the array is free for it two cycles after
  // it asked; the hits already in s4 are the only ones ahead of it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wait_q   <= '0;
      install_wait_q <= '0;
    end else begin
      if (!queue_head_valid || queue_pop) queue_wait_q <= '0;
      else if (queue_wait_q != 2'd3) queue_wait_q <= queue_wait_q + 1'b1;
      if (!install_valid || install_fire) install_wait_q <= '0;
      else if (install_wait_q != 2'd3) install_wait_q <= install_wait_q + 1'b1;
    end
  end

  assign force_slot = (queue_head_valid && queue_wait_q != 2'd0)
                      || (install_valid && install_wait_q != 2'd0);

  // pending read-modify-write and scrub writes, oldest at slot zero
  always_ff @(posedge clk) begin
    if (!rst_n) queue_count <= '0;
    else queue_count <= queue_count + WQ_COUNT_W'(queue_push) - WQ_COUNT_W'(queue_pop);
  end

  always_comb begin
    for (int unsigned i = 0; i < WRITE_QUEUE_DEPTH; i++)
    queue_valid[i] = queue_count > WQ_COUNT_W'(i);
  end

  always_ff @(posedge clk) begin
    logic [$clog2(WRITE_QUEUE_DEPTH)-1:0] slot;
    if (queue_pop) begin
      for (int unsigned i = 0; i + 1 < WRITE_QUEUE_DEPTH; i++) queue_entry[i] <= queue_entry[i+1];
    end
    slot = $clog2(WRITE_QUEUE_DEPTH)'(queue_count - WQ_COUNT_W'(queue_pop));
    if (queue_push) queue_entry[slot] <= queue_in;
  end

  assign queue_head_valid = queue_valid[0];

  // same-line tracking: s2 compares the op against s4, s5, s6 and the queue; in s3 the match
  // bits move with their entries, and only s4, which s3 filled the cycle before, is compared
  function automatic logic holds_line(data_op_e dop);
    return dop inside {DOP_LOAD, DOP_STORE, DOP_RMW, DOP_SNOOP, DOP_SCRUB};
  endfunction

  function automatic logic [WRITE_QUEUE_DEPTH-1:0] queue_next(
      input logic [WRITE_QUEUE_DEPTH-1:0] bits, input logic pop, input logic push,
      input logic push_bit, input logic [WQ_COUNT_W-1:0] count);
    logic [WRITE_QUEUE_DEPTH-1:0] next;
    next = pop ? (bits >> 1) : bits;
    if (push) next[$clog2(WRITE_QUEUE_DEPTH)'(count-WQ_COUNT_W'(pop))] = push_bit;
    return next;
  endfunction

  logic                         s2_busy_s4;
  logic                         s2_busy_s5;
  logic                         s2_busy_s6;
  logic [WRITE_QUEUE_DEPTH-1:0] s2_busy_queue;
  logic                         s3_busy_s4;
  logic                         s3_busy_s5_q;
  logic                         s3_busy_s6_q;
  logic [WRITE_QUEUE_DEPTH-1:0] s3_busy_queue_q;

  always_comb begin
    s2_busy_s4 = s4_valid_q && holds_line(s4_q.dop) && s4_q.op.req.line == s2_line;
    s2_busy_s5 = s5_valid_q && holds_line(s5_q.dop) && s5_q.op.req.line == s2_line;
    s2_busy_s6 = s6_valid_q && holds_line(s6_q.dop) && s6_q.op.req.line == s2_line;
    for (int unsigned q = 0; q < WRITE_QUEUE_DEPTH; q++) begin
      s2_busy_queue[q] = queue_valid[q] && queue_entry[q].line == s2_line;
    end
  end

  assign s3_busy_s4 = s4_valid_q && holds_line(s4_q.dop) && s4_q.op.req.line == s3_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_busy_s5_q    <= 1'b0;
      s3_busy_s6_q    <= 1'b0;
      s3_busy_queue_q <= '0;
    end else if (s3_load) begin
      s3_busy_s5_q    <= s2_busy_s4;
      s3_busy_s6_q    <= s2_busy_s5;
      s3_busy_queue_q <= queue_next(s2_busy_queue, queue_pop, queue_push, s2_busy_s6, queue_count);
    end else begin
      s3_busy_s5_q <= s3_busy_s4;
      s3_busy_s6_q <= s3_busy_s5_q;
      s3_busy_queue_q <= queue_next(
          s3_busy_queue_q, queue_pop, queue_push, s3_busy_s6_q, queue_count
      );
    end
  end

  assign s3_line_busy = s3_busy_s4 || s3_busy_s5_q || s3_busy_s6_q || s3_busy_queue_q != '0;

  // s5: check and correct
  for (genvar w = 0; w < WORDS_PER_LINE; w++) begin : g_check
    sea_secded_dec #(
        .DATA_W(WORD_W)
    ) u_decode (
        .code_in     (read_codes[w]),
        .data_out    (s5_words[w]),
        .syndrome    (s5_syndrome[w]),
        .single_error(s5_single[w]),
        .double_error(s5_double[w])
    );
  end

  // a victim line written in this cycle is not yet in the ram, so a snoop answered from it
  // keeps the line s6 is writing
  assign victim_bypass = victim_read_valid && victim_data_valid
                         && victim_data_index == victim_read_index;

  always_ff @(posedge clk) begin
    if (!rst_n) victim_bypass_q <= 1'b0;
    else victim_bypass_q <= victim_bypass;
  end

  always_ff @(posedge clk) begin
    if (s5_valid_q) begin
      if (!victim_bypass) s6_data_q <= s5_words;
      s6_single_q <= s5_single & {WORDS_PER_LINE{s5_q.array_read}};
      s6_double_q <= s5_double & {WORDS_PER_LINE{s5_q.array_read}};
      s6_syndrome_q <= s5_syndrome;
      s6_old_operand_q <= amo_operand(s5_words, s5_q.op.req.amo_wide, s5_q.op.req.amo_offset[5:2]);
      s6_operand_q <= amo_operand(
          s5_payload_q.data, s5_q.op.req.amo_wide, s5_q.op.req.amo_offset[5:2]
      );
    end
  end

  // s6: respond, merge, hand lines on
  assign s6_read = s6_valid_q && s6_q.array_read;
  assign s6_ue   = s6_read && (s6_double_q != '0);
  assign s6_ce   = s6_read && (s6_single_q != '0);

  always_comb begin
    s6_error_word = '0;
    for (int w = WORDS_PER_LINE - 1; w >= 0; w--) begin
      if (s6_double_q[w] || (s6_single_q[w] && s6_double_q == '0)) s6_error_word = WORD_IDX_W'(w);
    end
  end

  sea_amo_alu u_alu (
      .req        (s6_q.op.req),
      .payload    (s6_payload_q),
      .line_in    (s6_data_q),
      .old_operand(s6_old_operand_q),
      .operand    (s6_operand_q),
      .line_out   (alu_line),
      .old_value  (alu_old)
  );

  always_comb begin
    unique case (s6_q.op.req.op)
      REQ_LOAD: s6_kind = RSP_KIND_READ;
      REQ_AMO:  s6_kind = RSP_KIND_AMO;
      default:  s6_kind = RSP_KIND_WRITE;
    endcase
  end

  assign s6_response_op = s6_valid_q && (s6_q.dop == DOP_LOAD || s6_q.dop == DOP_STORE
                                         || s6_q.dop == DOP_RMW || s6_q.dop == DOP_RESPOND);

  // uncorrectable data under a request: a dirty line is written back poisoned, a clean
  // line is dropped and the request misses again once
  assign ue_dirty = s6_ue && (s6_q.dop == DOP_LOAD || s6_q.dop == DOP_RMW) && s6_q.dirty;
  assign ue_replay = s6_ue && (s6_q.dop == DOP_LOAD || s6_q.dop == DOP_RMW) && !s6_q.dirty
                     && !s6_q.op.ue_retried;

  assign victim_alloc_valid = ue_dirty && victim_alloc_available;
  assign victim_alloc_line = s6_q.op.req.line;

  // a clean that finds uncorrectable data has written it back poisoned, and drops the line it
  // kept; the way is barred as a victim until then, so it still holds that line
  assign s6_line_op = s6_valid_q && s6_q.op.kind == OP_PORT && is_line_op(s6_q.op.req.op);
  assign ue_clean_op = s6_ue && s6_line_op && s6_q.op.req.op == REQ_CLEAN;

  assign tag_write_valid = ue_replay || victim_alloc_valid || ue_clean_op;
  assign tag_write_set = s6_q.set[SET_W-1:0];
  assign tag_write_way = s6_q.way[WAY_W-1:0];

  // a dropped way still flagged prefetched was never used
  always_comb begin
    unused_entry           = '0;
    unused_entry.pf_src    = s6_q.pf_src;
    unused_entry.pf_stream = s6_q.pf_stream;
  end
  assign unused_valid = tag_write_valid && s6_q.prefetched;
  assign unused_line = s6_q.op.req.line;

  assign replay_valid = ue_replay;
  assign replay_index = s6_q.op.wait_index;
  assign replay_line = s6_q.op.req.line;

  assign rsp_valid = s6_response_op && !ue_replay;
  assign free_valid = rsp_valid || s6_line_op;
  assign free_index = s6_q.op.wait_index;

  assign op_done_valid = s6_valid_q && s6_q.dop == DOP_NONE
                         && (s6_line_op || s6_q.op.kind == OP_SETWAY);
  assign op_done.source = op_src_e'(s6_q.op.req.port[1:0]);
  assign op_done.error = s6_q.poison;

  always_comb begin
    rsp      = '0;
    rsp.port = s6_q.op.req.port;
    rsp.txn  = s6_q.op.req.txn;
    rsp.kind = s6_kind;
    rsp.resp = RESP_OKAY;
    rsp_data = '0;
    if (s6_q.dop == DOP_RESPOND) rsp.resp = s6_q.resp;
    else if (s6_ue) rsp.resp = RESP_SLVERR;
    else if (s6_q.dop == DOP_LOAD) rsp_data = s6_data_q;
    else if (s6_q.dop == DOP_RMW && s6_q.op.req.op == REQ_AMO) rsp_data = alu_old;
    rsp.beats = response_beats(s6_q.op.req, rsp.kind, rsp.resp);
  end

  assign queue_push = s6_valid_q && !s6_ue && (s6_q.dop == DOP_RMW || s6_q.dop == DOP_SCRUB);
  always_comb begin
    queue_in      = '0;
    queue_in.line = s6_q.op.req.line;
    queue_in.set  = s6_q.set;
    queue_in.way  = s6_q.way;
    queue_in.data = s6_q.dop == DOP_RMW ? alu_line : s6_data_q;
  end

  // an evicted or upgraded way no longer holds its line, so it is not scrubbed
  assign scrub_valid = s6_ce && !s6_ue && (s6_q.dop == DOP_LOAD || s6_q.dop == DOP_SNOOP);
  assign scrub.line = s6_q.op.req.line;
  assign scrub.way = s6_q.way;

  // snoop answer, from the array or a victim entry
  assign victim_read_valid = s5_valid_q && s5_q.dop == DOP_SNOOP && s5_q.snoop_data
                             && s5_q.snoop_from_victim;
  assign victim_read_index = s5_q.victim_index;

  assign snoop_valid = s6_valid_q && s6_q.dop == DOP_SNOOP;
  always_comb begin
    snoop_rsp      = '0;
    snoop_rsp.op   = s6_q.snoop_answer;
    snoop_rsp.id   = s6_q.op.snp.id;
    snoop_rsp.data = s6_q.snoop_data;
    snoop_data     = s6_data_q;
    if (s6_q.snoop_data) begin
      if (s6_q.snoop_from_victim) begin
        snoop_data       = victim_bypass_q ? s6_data_q : victim_read_data;
        snoop_rsp.poison = victim_entry_poison[s6_q.victim_index];
      end else begin
        snoop_rsp.poison = s6_q.poison || s6_ue;
      end
    end
  end

  assign fill_copy_valid   = s6_valid_q && s6_q.dop == DOP_UPGRADE;
  assign fill_copy_index   = s6_q.fill_index;
  assign victim_data_valid = (s6_valid_q && s6_q.dop == DOP_VICTIM) || victim_alloc_valid;
  assign victim_data_index = victim_alloc_valid ? victim_alloc_index : s6_q.victim_index;
  assign copy_data         = s6_data_q;
  assign copy_poison       = s6_q.poison || s6_ue;

  // one error report a cycle: uncorrectable, then corrected, then poison
  always_comb begin
    err_valid    = 1'b0;
    err          = '0;
    // an eviction reads the victim's line, not the line of the miss that caused it
    err.line     = s6_q.dop == DOP_VICTIM ? victim_entry_line[s6_q.victim_index] : s6_q.op.req.line;
    err.bank     = BANK_IDX_W'(BANK_INDEX);
    err.set      = s6_q.set;
    err.way      = s6_q.way;
    err.word     = s6_error_word;
    err.syndrome = 8'(s6_syndrome_q[s6_error_word]);
    if (s6_ue) begin
      err_valid = 1'b1;
      err.kind  = ERR_DATA_UE;
    end else if (s6_ce && s6_q.dop != DOP_SCRUB) begin
      err_valid = 1'b1;
      err.kind  = ERR_DATA_CE;
    end else if (s6_valid_q && s6_q.dop == DOP_RESPOND && s6_q.poison) begin
      err_valid    = 1'b1;
      err.kind     = ERR_POISON;
      err.syndrome = '0;
      err.word     = '0;
    end
  end

endmodule
