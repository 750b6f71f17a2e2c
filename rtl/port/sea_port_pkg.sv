package sea_port_pkg;
  import sea_pkg::*;

  localparam int unsigned BEAT_COUNT_W = LINE_OFF_W + 1;
  localparam int unsigned BURST_BEATS_W = 9;

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'b00,
    AXI_BURST_INCR  = 2'b01,
    AXI_BURST_WRAP  = 2'b10
  } axi_burst_e;

  // one line of a burst, as the splitter hands it out
  typedef struct packed {
    logic [LINE_ADDR_W-1:0]  line;
    logic [LINE_OFF_W-1:0]   offset;
    logic [2:0]              size;
    logic [BEAT_COUNT_W-1:0] beats;
    logic [LINE_OFF_W-1:0]   wrap_mask;
    logic                    last;
    logic                    in_window;
  } split_line_t;

  // read line ready for a bank queue
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [TXN_W-1:0]       slot;
    logic [STREAM_ID_W-1:0] stream;
  } read_line_t;

  typedef enum logic [1:0] {
    WLINE_STORE = 2'd0,
    WLINE_AMO   = 2'd1,
    WLINE_LOCAL = 2'd2
  } write_line_kind_e;

  // write line ready for a bank queue; local lines only update the burst
  typedef struct packed {
    write_line_kind_e       kind;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_BYTES-1:0]  mask;
    logic [LINE_W-1:0]      data;
    amo_op_e                amo_op;
    logic                   amo_wide;
    logic [LINE_OFF_W-1:0]  amo_offset;
    logic [63:0]            amo_compare;
    logic [TXN_W-1:0]       burst;
    logic                   last;
    axi_resp_e              resp;
    logic                   need_read_beat;
    logic [AXI_ID_W-1:0]    id;
    logic [STREAM_ID_W-1:0] stream;
  } write_line_t;

  // store payload parked until its line is issued
  typedef struct packed {
    logic [LINE_BYTES-1:0] mask;
    logic [LINE_W-1:0]     data;
    amo_op_e               amo_op;
    logic                  amo_wide;
    logic [LINE_OFF_W-1:0] amo_offset;
    logic [63:0]           amo_compare;
  } store_data_t;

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

  function automatic logic page_in_window(logic [PAGE_W-1:0] page, window_t window);
    return (page >= window.base) && (page < window.limit);
  endfunction

  function automatic axi_resp_e worst_resp(axi_resp_e a, axi_resp_e b);
    return (a > b) ? a : b;
  endfunction

  // byte lanes of one narrow beat inside its 32-byte half
  function automatic logic [AXI_STRB_W-1:0] beat_lanes(logic [2:0] size, logic [4:0] offset);
    logic [AXI_STRB_W-1:0] ones;
    ones = AXI_STRB_W'((64'd1 << (6'd1 << size)) - 64'd1);
    return ones << offset;
  endfunction

  // next beat offset inside a line, wrapping inside the mask
  function automatic logic [LINE_OFF_W-1:0] next_offset(
      logic [LINE_OFF_W-1:0] offset, logic [2:0] size, logic [LINE_OFF_W-1:0] wrap_mask);
    logic [LINE_OFF_W-1:0] step;
    step = LINE_OFF_W'(7'd1 << size);
    return (offset & ~wrap_mask) | ((offset + step) & wrap_mask);
  endfunction

endpackage
