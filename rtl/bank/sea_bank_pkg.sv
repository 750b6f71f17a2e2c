package sea_bank_pkg;
  import sea_pkg::*;

  // widest tag: 64 KiB over 16 ways leaves 64 sets
  localparam int unsigned TAG_MAX_W = 36;
  localparam int unsigned FILL_IDX_W = 8;
  localparam int unsigned WAIT_IDX_W = 8;
  localparam int unsigned FILL_EXTRA = 2;
  localparam int unsigned WAIT_EXTRA = 8;
  localparam int unsigned RSP_FIFO_DEPTH = 10;
  localparam int unsigned SNPRSP_FIFO_DEPTH = 8;
  localparam int unsigned SNOOP_RETRY_DEPTH = 8;
  localparam int unsigned WRITE_QUEUE_DEPTH = 2;
  localparam int unsigned SCRUB_QUEUE_DEPTH = 2;
  localparam int unsigned ERR_FIFO_DEPTH = 4;
  localparam int unsigned ARRIVAL_DEPTH = 2;
  localparam int unsigned SNOOP_IN_DEPTH = 2;
  // line operation completions: one a cycle from s6 and one from a WbAck, against one a cycle
  // out; at most an op per cycle passes s3 and eight victim entries can owe one, so twelve fit
  localparam int unsigned OP_DONE_DEPTH = 16;
  localparam int unsigned PROBE_ANSWER_DEPTH = 8;

  // bank arrays above this size take register-file macros
  localparam int unsigned RAM_FLOP_BITS_MAX = 1024;

  // the wide part of a request, written to the wait buffer ram at arrival
  typedef struct packed {
    logic [LINE_BYTES-1:0] mask;
    logic [LINE_W-1:0]     data;
    logic [63:0]           amo_compare;
  } wait_data_t;

  localparam int unsigned WAIT_DATA_W = $bits(wait_data_t);

  // the narrow part, kept in flops and carried by the lookup stages
  typedef struct packed {
    req_op_e                   op;
    logic [LINE_ADDR_W-1:0]    line;
    amo_op_e                   amo_op;
    logic                      amo_wide;
    logic [LINE_OFF_W-1:0]     amo_offset;
    logic [STREAM_ID_W-1:0]    stream;
    logic [PORT_IDX_W-1:0]     port;
    logic [TXN_W-1:0]          txn;
    logic [BEATS_PER_LINE-1:0] beats;
    logic [WORDS_PER_LINE-1:0] words;
    logic                      whole_words;
  } pipe_req_t;

  // request fields other than the line, held in the wait buffer's header rams. ops carry only the
  // line from s0 to s2, where the rest is merged in from the ram read in s1
  typedef struct packed {
    req_op_e                   op;
    amo_op_e                   amo_op;
    logic                      amo_wide;
    logic [LINE_OFF_W-1:0]     amo_offset;
    logic [STREAM_ID_W-1:0]    stream;
    logic [PORT_IDX_W-1:0]     port;
    logic [TXN_W-1:0]          txn;
    logic [BEATS_PER_LINE-1:0] beats;
    logic [WORDS_PER_LINE-1:0] words;
    logic                      whole_words;
  } wait_header_t;

  localparam int unsigned WAIT_HEADER_W = $bits(wait_header_t);

  function automatic logic mask_whole_words(logic [LINE_BYTES-1:0] mask);
    logic whole;
    whole = 1'b1;
    for (int unsigned w = 0; w < WORDS_PER_LINE; w++) begin
      if (mask[w*4+:4] != 4'h0 && mask[w*4+:4] != 4'hf) whole = 1'b0;
    end
    return whole;
  endfunction

  function automatic logic [WORDS_PER_LINE-1:0] mask_words(logic [LINE_BYTES-1:0] mask);
    logic [WORDS_PER_LINE-1:0] words;
    for (int unsigned w = 0; w < WORDS_PER_LINE; w++) words[w] = |mask[w*4+:4];
    return words;
  endfunction

  // a line operation by line address is an OP_PORT op with a wait entry; one by set and way
  // reads the tag as OP_SETWAY first
  typedef enum logic [1:0] {
    OP_PORT   = 2'd0,
    OP_SNOOP  = 2'd1,
    OP_SCRUB  = 2'd2,
    OP_SETWAY = 2'd3
  } op_kind_e;

  // fresh ops come from the port, replays from the replay queue,
  // re-entries from the head of a draining wait list
  typedef enum logic [1:0] {
    SRC_FRESH   = 2'd0,
    SRC_REPLAY  = 2'd1,
    SRC_REENTRY = 2'd2
  } op_source_e;

  typedef struct packed {
    logic                  victim;
    logic [FILL_IDX_W-1:0] index;
  } owner_t;

  // resources an op killed at s3 waits for
  typedef struct packed {
    logic way;
    logic victim;
    logic fill;
    logic mshr;
  } resource_t;

  typedef struct packed {
    logic [TAG_MAX_W-1:0]   tag;
    logic [STREAM_ID_W-1:0] pf_stream;
    pf_src_e                pf_src;
    logic                   prefetched;
    logic                   poison;
    owner_e                 owner;
    mesi_e                  state;
  } tag_entry_t;

  localparam int unsigned TAG_FLAGS_W = 6 + STREAM_ID_W;

  typedef struct packed {
    op_kind_e              kind;
    op_source_e            source;
    logic [WAIT_IDX_W-1:0] wait_index;
    owner_t                origin;
    logic                  ue_retried;
    logic [WAY_IDX_W-1:0]  scrub_way;
    h2d_snp_t              snp;
    pipe_req_t             req;
  } pipe_op_t;

  // work the data stages do for an op leaving s3
  typedef enum logic [3:0] {
    DOP_NONE    = 4'd0,
    DOP_LOAD    = 4'd1,
    DOP_STORE   = 4'd2,
    DOP_RMW     = 4'd3,
    DOP_SNOOP   = 4'd4,
    DOP_VICTIM  = 4'd5,
    DOP_UPGRADE = 4'd6,
    DOP_SCRUB   = 4'd7,
    DOP_RESPOND = 4'd8
  } data_op_e;

  typedef struct packed {
    data_op_e                  dop;
    logic                      array_read;
    logic                      array_write;
    logic [SET_IDX_W-1:0]      set;
    logic [WAY_IDX_W-1:0]      way;
    logic [WORDS_PER_LINE-1:0] word_enable;
    logic                      dirty;
    logic                      poison;
    axi_resp_e                 resp;
    d2h_snprsp_op_e            snoop_answer;
    logic                      snoop_data;
    logic                      snoop_from_victim;
    logic [VICTIM_IDX_W-1:0]   victim_index;
    logic [FILL_IDX_W-1:0]     fill_index;
    // the line is under device bias, for a victim entry s6 makes
    logic                      device_bias;
    // the hit way stays flagged prefetched after s3, for an unused report if s6 drops it
    logic                      prefetched;
    pf_src_e                   pf_src;
    logic [STREAM_ID_W-1:0]    pf_stream;
    pipe_op_t                  op;
  } data_cmd_t;

  // one pending data array write: rmw second pass or scrub
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [SET_IDX_W-1:0]   set;
    logic [WAY_IDX_W-1:0]   way;
    logic [LINE_W-1:0]      data;
  } array_write_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [WAY_IDX_W-1:0]   way;
  } scrub_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [WAIT_IDX_W-1:0]  index;
  } arrival_t;

  // verilator lint_off UNUSEDSIGNAL
  // each half of the split reads only its own fields of the request
  function automatic wait_data_t wait_data_of(bank_req_t req);
    wait_data_t payload;
    payload.mask        = req.mask;
    payload.data        = req.data;
    payload.amo_compare = req.amo_compare;
    return payload;
  endfunction

  function automatic pipe_req_t pipe_req_of(bank_req_t req);
    pipe_req_t narrow;
    narrow.op          = req.op;
    narrow.line        = req.line;
    narrow.amo_op      = req.amo_op;
    narrow.amo_wide    = req.amo_wide;
    narrow.amo_offset  = req.amo_offset;
    narrow.stream      = req.stream;
    narrow.port        = req.port;
    narrow.txn         = req.txn;
    narrow.beats       = req.beats;
    narrow.words       = mask_words(req.mask);
    narrow.whole_words = mask_whole_words(req.mask);
    return narrow;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // the line stays with the op
  function automatic wait_header_t header_of(pipe_req_t req);
    wait_header_t header;
    header.op          = req.op;
    header.amo_op      = req.amo_op;
    header.amo_wide    = req.amo_wide;
    header.amo_offset  = req.amo_offset;
    header.stream      = req.stream;
    header.port        = req.port;
    header.txn         = req.txn;
    header.beats       = req.beats;
    header.words       = req.words;
    header.whole_words = req.whole_words;
    return header;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic pipe_req_t with_header(logic [LINE_ADDR_W-1:0] line, wait_header_t header);
    pipe_req_t req;
    req.op          = header.op;
    req.line        = line;
    req.amo_op      = header.amo_op;
    req.amo_wide    = header.amo_wide;
    req.amo_offset  = header.amo_offset;
    req.stream      = header.stream;
    req.port        = header.port;
    req.txn         = header.txn;
    req.beats       = header.beats;
    req.words       = header.words;
    req.whole_words = header.whole_words;
    return req;
  endfunction

  // a request as s0 to s2 carry it
  function automatic pipe_req_t line_only(logic [LINE_ADDR_W-1:0] line);
    pipe_req_t req;
    req      = '0;
    req.line = line;
    return req;
  endfunction

  // a response waiting in the response queue; beats names the beats to send
  typedef struct packed {
    logic [PORT_IDX_W-1:0]     port;
    logic [TXN_W-1:0]          txn;
    rsp_kind_e                 kind;
    axi_resp_e                 resp;
    logic [BEATS_PER_LINE-1:0] beats;
  } rsp_head_t;

  // a snoop answer waiting in the snoop answer queue
  typedef struct packed {
    d2h_snprsp_op_e      op;
    logic [SNP_ID_W-1:0] id;
    logic                data;
    logic                poison;
  } snoop_head_t;

  // verilator lint_off UNUSEDSIGNAL
  // beats a response sends: a read its requested ones, or on an error the first of them,
  // an atomic the one holding its operand, anything else beat zero
  function automatic logic [BEATS_PER_LINE-1:0] response_beats(pipe_req_t req, rsp_kind_e kind,
                                                               axi_resp_e resp);
    logic [BEATS_PER_LINE-1:0] beats;
    beats = 2'b01;
    if (kind == RSP_KIND_READ && req.beats == 2'b10) beats = 2'b10;
    else if (kind == RSP_KIND_READ && req.beats == 2'b11 && resp == RESP_OKAY) beats = 2'b11;
    else if (kind == RSP_KIND_AMO && req.amo_offset[5]) beats = 2'b10;
    return beats;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // an atomic's 32- or 64-bit operand at its offset in a line; the alu takes both operands
  // from registers, so this select is done a cycle ahead of the add
  function automatic logic [63:0] amo_operand(logic [LINE_W-1:0] line, logic amo_wide,
                                              logic [WORD_IDX_W-1:0] amo_word);
    logic [WORDS_PER_LINE-1:0][WORD_W-1:0] words;
    logic [WORD_IDX_W-1:0] low_word;
    logic [63:0] operand;
    words    = line;
    low_word = amo_wide ? {amo_word[3:1], 1'b0} : amo_word;
    operand  = {words[low_word|WORD_IDX_W'(1)], words[low_word]};
    if (!amo_wide) operand[63:32] = '0;
    return operand;
  endfunction

  // line operations ride in the request opcode and keep their source in the port field
  function automatic logic is_line_op(req_op_e op);
    return op inside {REQ_CLEAN, REQ_INV, REQ_CLEAN_INV};
  endfunction

  function automatic req_op_e line_op_code(maint_op_e kind);
    unique case (kind)
      MAINT_INV:       return REQ_INV;
      MAINT_CLEAN_INV: return REQ_CLEAN_INV;
      default:         return REQ_CLEAN;
    endcase
  endfunction

  // a line operation's completion, from s6 or from the WbAck of its writeback
  typedef struct packed {
    op_src_e source;
    logic    error;
  } op_done_t;

endpackage
