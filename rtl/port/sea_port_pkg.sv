package sea_port_pkg;
  import sea_pkg::*;

  localparam int unsigned BEAT_COUNT_W = LINE_OFF_W + 1;
  localparam int unsigned BURST_BEATS_W = 9;

  // address handshakes waiting for their lines to reach the bank queues, per direction
  localparam int unsigned ORDER_ENTRIES = 8;
  localparam int unsigned ORDER_W = 3;
  localparam int unsigned LINE_IN_PAGE_W = PAGE_OFF_W - LINE_OFF_W;

  // the order tables keep the low page bits only; pages that share them count as one, which
  // can only make a request wait longer
  localparam int unsigned PAGE_TAG_W = 12;

  // per-entry fields read only by index go to a register file above this size
  localparam int unsigned FIELD_FLOP_BITS = 512;

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'b00,
    AXI_BURST_INCR  = 2'b01,
    AXI_BURST_WRAP  = 2'b10
  } axi_burst_e;

  // one line of a burst, as the splitter hands it out. a wrap burst that comes back to its first
  // line has that line once at the bank: its first record asks for the whole line (whole), its
  // last record takes its beats from the first (reuse), and the record before that is the last
  // one sent to a bank (bank_last)
  typedef struct packed {
    logic [LINE_ADDR_W-1:0]  line;
    logic [LINE_OFF_W-1:0]   offset;
    logic [2:0]              size;
    logic [BEAT_COUNT_W-1:0] beats;
    logic [LINE_OFF_W-1:0]   wrap_mask;
    logic                    last;
    logic                    whole;
    logic                    reuse;
    logic                    bank_last;
  } split_line_t;

  // read line ready for a bank queue; first names the slot of the burst's first line
  typedef struct packed {
    logic [LINE_ADDR_W-1:0]    line;
    logic [TXN_W-1:0]          slot;
    logic [TXN_W-1:0]          first;
    logic [BEATS_PER_LINE-1:0] halves;
    logic [STREAM_ID_W-1:0]    stream;
    logic [ORDER_W-1:0]        order;
    logic                      last;
  } read_line_t;

  typedef enum logic [1:0] {
    WLINE_STORE = 2'd0,
    WLINE_AMO   = 2'd1,
    WLINE_LOCAL = 2'd2
  } write_line_kind_e;

  // write line ready for a bank queue, its mask and data beside it; local lines only update
  // the burst
  typedef struct packed {
    write_line_kind_e       kind;
    logic [LINE_ADDR_W-1:0] line;
    amo_op_e                amo_op;
    logic                   amo_wide;
    logic [LINE_OFF_W-1:0]  amo_offset;
    logic [TXN_W-1:0]       burst;
    logic                   last;
    axi_resp_e              resp;
    logic                   need_read_beat;
    logic [AXI_ID_W-1:0]    id;
    logic [STREAM_ID_W-1:0] stream;
    logic [ORDER_W-1:0]     order;
  } write_line_t;

  // line buffer entry: store bytes and mask, and the atomic fields
  typedef struct packed {
    amo_op_e               amo_op;
    logic                  amo_wide;
    logic [LINE_OFF_W-1:0] amo_offset;
    logic [LINE_BYTES-1:0] mask;
    logic [LINE_W-1:0]     data;
  } line_entry_t;

  localparam int unsigned LINE_ENTRY_W = $bits(line_entry_t);

  // one r beat on its way out
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    axi_resp_e             resp;
    logic                  last;
  } read_beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
  } write_resp_t;

  // response beat without its data, registered on entry
  typedef struct packed {
    logic [TXN_W-1:0] txn;
    rsp_kind_e        kind;
    axi_resp_e        resp;
    logic             beat;
    logic             last;
  } rsp_head_t;

  // atomic r beat, the old value repeated over the beat and cut to its lanes on the way out
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
    logic [4:0]          offset;
    logic                wide;
    logic [63:0]         value;
  } amo_beat_t;

  // 32-byte halves of a line that one line record of a burst touches; a record that runs past
  // the end of the line is a wrap burst of the whole line
  function automatic logic [BEATS_PER_LINE-1:0] line_halves(
      logic [LINE_OFF_W-1:0] offset, logic [2:0] size, logic [BEAT_COUNT_W-1:0] beats,
      logic [LINE_OFF_W-1:0] wrap_mask);
    logic [LINE_OFF_W-1:0] first;
    logic [          11:0] last;
    if (wrap_mask != '1) begin
      first = offset & ~wrap_mask;
      last  = 12'(first | wrap_mask);
    end else begin
      first = offset;
      last  = 12'(offset) + (12'(beats) << size) - 12'd1;
    end
    return (last >= 12'(LINE_BYTES) || first[LINE_OFF_W-1] != last[LINE_OFF_W-1]) ? 2'b11
         : (2'b01 << first[LINE_OFF_W-1]);
  endfunction

  function automatic logic page_in_window(logic [PAGE_W-1:0] page, window_t window);
    return (page >= window.base) && (page < window.limit);
  endfunction

  // an incr burst must stay inside its 4 KiB page
  function automatic logic crosses_page(logic [PAGE_OFF_W-1:0] offset, logic [7:0] len,
                                        logic [2:0] size);
    logic [PAGE_OFF_W-1:0] aligned;
    logic [          15:0] last_beat;
    aligned   = offset & ~((PAGE_OFF_W'(1) << size) - PAGE_OFF_W'(1));
    last_beat = 16'(aligned) + (16'(len) << size);
    return last_beat >= 16'(1 << PAGE_OFF_W);
  endfunction

  // lowest set bit, by a log-depth prefix or rather than a carry chain
  localparam int unsigned PICK_W = 64;

  function automatic logic [PICK_W-1:0] lowest_one(logic [PICK_W-1:0] bits);
    logic [PICK_W-1:0] below;
    below = bits << 1;
    for (int step = 1; step < PICK_W; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~below;
  endfunction

  // every bit above the set one
  function automatic logic [PICK_W-1:0] above_one(logic [PICK_W-1:0] one_hot);
    logic [PICK_W-1:0] above;
    above = one_hot << 1;
    for (int step = 1; step < PICK_W; step = step * 2) begin
      above = above | (above << step);
    end
    return above;
  endfunction

  function automatic axi_resp_e worst_resp(axi_resp_e a, axi_resp_e b);
    return (a > b) ? a : b;
  endfunction

  // byte lanes of one narrow beat inside its 32-byte half, for an offset aligned to the size:
  // the lanes whose address bits above the size match the offset
  function automatic logic [AXI_STRB_W-1:0] beat_lanes(logic [2:0] size, logic [4:0] offset);
    logic [AXI_STRB_W-1:0] lanes;
    logic [           4:0] keep;
    keep = (size > 3'd4) ? 5'd0 : ~5'((6'd1 << size) - 6'd1);
    for (int i = 0; i < AXI_STRB_W; i++) begin
      lanes[i] = ((5'(i) ^ offset) & keep) == 5'd0;
    end
    return lanes;
  endfunction

  // next beat offset inside a line, wrapping inside the mask
  function automatic logic [LINE_OFF_W-1:0] next_offset(
      logic [LINE_OFF_W-1:0] offset, logic [2:0] size, logic [LINE_OFF_W-1:0] wrap_mask);
    logic [LINE_OFF_W-1:0] step;
    step = LINE_OFF_W'(7'd1 << size);
    return (offset & ~wrap_mask) | ((offset + step) & wrap_mask);
  endfunction

endpackage
