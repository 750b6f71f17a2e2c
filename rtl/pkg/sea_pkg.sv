package sea_pkg;

  // fixed geometry
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W = 512;
  localparam int unsigned LINE_OFF_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFF_W;
  localparam int unsigned PAGE_OFF_W = 12;
  localparam int unsigned PAGE_W = ADDR_W - PAGE_OFF_W;
  localparam int unsigned LINES_PER_PAGE = 64;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS_PER_LINE = 16;
  localparam int unsigned WORD_IDX_W = 4;
  localparam int unsigned DATA_CHECK_W = 7;
  localparam int unsigned DATA_CODE_W = WORD_W + DATA_CHECK_W;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEATS_PER_LINE = 2;
  localparam int unsigned DEV_MEM_MAX_BYTES_LOG2 = 36;
  localparam int unsigned BIAS_CACHE_ENTRIES = 1024;
  localparam int unsigned BIAS_PAGES_PER_ENTRY = 64;

  // parameter ranges
  localparam int unsigned CAPACITY_MIN = 64 * 1024;
  localparam int unsigned CAPACITY_MAX = 2 * 1024 * 1024;
  localparam int unsigned MAX_PORTS = 8;
  localparam int unsigned MAX_BANKS = 8;
  localparam int unsigned MAX_WAYS = 16;
  localparam int unsigned MAX_MSHRS = 128;
  localparam int unsigned MAX_STRIDE_ENGINES = 32;
  localparam int unsigned MAX_WALKERS = 8;

  // index widths sized for the largest corner
  localparam int unsigned PORT_IDX_W = 3;
  localparam int unsigned BANK_IDX_W = 3;
  localparam int unsigned WAY_IDX_W = 4;
  localparam int unsigned SET_IDX_W = 16;
  localparam int unsigned MSHR_IDX_W = 7;
  localparam int unsigned MSHR_GEN_W = 2;
  localparam int unsigned VICTIMS_PER_BANK = 8;
  localparam int unsigned VICTIM_IDX_W = 3;
  localparam int unsigned TXN_W = 6;

  // accelerator ports
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_ADDR_W = ADDR_W;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned STREAM_ID_W = 6;
  localparam int unsigned AMO_OPC_W = 3;
  localparam int unsigned ARUSER_W = STREAM_ID_W;
  localparam int unsigned AWUSER_W = STREAM_ID_W + AMO_OPC_W;

  // device memory master
  localparam int unsigned DEV_AXI_ID_W = 6;
  localparam int unsigned DEV_AXI_DATA_W = 512;
  localparam int unsigned DEV_AXI_STRB_W = DEV_AXI_DATA_W / 8;
  localparam int unsigned DEV_AXI_USER_W = 1;

  // apb
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // axi response codes
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // awuser opcode field, awuser[8:6]
  typedef enum logic [AMO_OPC_W-1:0] {
    WOP_WRITE     = 3'd0,
    WOP_FETCH_ADD = 3'd1,
    WOP_SWAP      = 3'd2,
    WOP_CMP_SWAP  = 3'd3,
    WOP_HINT      = 3'd4
  } write_op_e;

  // bank request opcodes
  typedef enum logic [2:0] {
    REQ_LOAD      = 3'd0,
    REQ_STORE     = 3'd1,
    REQ_AMO       = 3'd2,
    REQ_PREFETCH  = 3'd3,
    REQ_PROBE     = 3'd4,
    REQ_CLEAN     = 3'd5,
    REQ_INV       = 3'd6,
    REQ_CLEAN_INV = 3'd7
  } req_op_e;

  typedef enum logic [1:0] {
    AMO_ADD  = 2'd0,
    AMO_SWAP = 2'd1,
    AMO_CAS  = 2'd2
  } amo_op_e;

  typedef enum logic [1:0] {
    RSP_KIND_READ  = 2'd0,
    RSP_KIND_WRITE = 2'd1,
    RSP_KIND_AMO   = 2'd2,
    RSP_KIND_HINT  = 2'd3
  } rsp_kind_e;

  // one line request from a port to a bank
  typedef struct packed {
    req_op_e                op;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_BYTES-1:0]  mask;
    logic [LINE_W-1:0]      data;
    amo_op_e                amo_op;
    logic                   amo_wide;
    logic [LINE_OFF_W-1:0]  amo_offset;
    logic [63:0]            amo_compare;
    logic [STREAM_ID_W-1:0] stream;
    logic [PORT_IDX_W-1:0]  port;
    logic [TXN_W-1:0]       txn;
    logic [BEATS_PER_LINE-1:0] beats;
  } bank_req_t;

  // one response beat from a bank to a port; a read sends one beat per bit of its
  // request's beats field, lowest first and back to back, other kinds send one
  typedef struct packed {
    logic [PORT_IDX_W-1:0] port;
    logic [TXN_W-1:0]      txn;
    rsp_kind_e             kind;
    axi_resp_e             resp;
    logic                  beat;
    logic                  last;
    logic [BEAT_W-1:0]     data;
  } bank_rsp_t;

  // cache line states
  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } mesi_e;

  typedef enum logic {
    OWNER_HOST   = 1'b0,
    OWNER_DEVICE = 1'b1
  } owner_e;

  typedef enum logic {
    PF_SRC_STRIDE = 1'b0,
    PF_SRC_WALKER = 1'b1
  } pf_src_e;

  // link tag: names an mshr request or a victim writeback
  typedef struct packed {
    logic                  victim;
    logic [BANK_IDX_W-1:0] bank;
    logic [MSHR_IDX_W-1:0] index;
    logic [MSHR_GEN_W-1:0] gen;
  } link_tag_t;

  localparam int unsigned LINK_TAG_W = $bits(link_tag_t);
  localparam int unsigned SNP_ID_W = 4;
  localparam int unsigned HOST_TAG_W = 6;

  // device to host request channel
  typedef enum logic [3:0] {
    DREQ_RD_SHARED   = 4'd0,
    DREQ_RD_OWN      = 4'd1,
    DREQ_UPGRADE     = 4'd2,
    DREQ_DIRTY_EVICT = 4'd3,
    DREQ_WB_CLEAN    = 4'd4,
    DREQ_BIAS_ACQ    = 4'd5,
    DREQ_LINK_RESET  = 4'd15
  } d2h_req_op_e;

  // host to device response channel
  typedef enum logic [3:0] {
    HRSP_GRANT_S        = 4'd0,
    HRSP_GRANT_E        = 4'd1,
    HRSP_GRANT_M        = 4'd2,
    HRSP_RETRY          = 4'd3,
    HRSP_WB_ACK         = 4'd4,
    HRSP_BIAS_GRANT     = 4'd5,
    HRSP_LINK_RESET_ACK = 4'd15
  } h2d_rsp_op_e;

  // host to device snoop channel
  typedef enum logic [1:0] {
    SNP_INV    = 2'd0,
    SNP_SHARED = 2'd1
  } h2d_snp_op_e;

  // device to host snoop response channel
  typedef enum logic [1:0] {
    SRSP_I       = 2'd0,
    SRSP_S       = 2'd1,
    SRSP_I_FWD_M = 2'd2,
    SRSP_S_FWD_M = 2'd3
  } d2h_snprsp_op_e;

  // host to device request channel, d build
  typedef enum logic {
    HREQ_RD = 1'b0,
    HREQ_WR = 1'b1
  } h2d_req_op_e;

  // device to host response channel, d build
  typedef enum logic [1:0] {
    DRSP_HOST_RD_DATA = 2'd0,
    DRSP_HOST_WR_ACK = 2'd1,
    DRSP_BIAS_GRANT_ACK = 2'd2
  } d2h_rsp_op_e;

  // device to host data beats
  typedef enum logic [1:0] {
    DDATA_WRITEBACK = 2'd0,
    DDATA_SNOOP     = 2'd1,
    DDATA_HOST_RD   = 2'd2
  } d2h_data_kind_e;

  // host to device data beats
  typedef enum logic {
    HDATA_GRANT   = 1'b0,
    HDATA_HOST_WR = 1'b1
  } h2d_data_kind_e;

  typedef struct packed {
    d2h_req_op_e            op;
    link_tag_t              tag;
    logic [LINE_ADDR_W-1:0] line;
  } d2h_req_t;

  typedef struct packed {
    h2d_rsp_op_e op;
    logic        with_data;
    link_tag_t   tag;
  } h2d_rsp_t;

  typedef struct packed {
    h2d_snp_op_e            op;
    logic [SNP_ID_W-1:0]    id;
    logic                   grant_pending;
    link_tag_t              grant_tag;
    logic [LINE_ADDR_W-1:0] line;
  } h2d_snp_t;

  typedef struct packed {
    d2h_snprsp_op_e      op;
    logic [SNP_ID_W-1:0] id;
  } d2h_snprsp_t;

  typedef struct packed {
    h2d_req_op_e            op;
    logic [HOST_TAG_W-1:0]  tag;
    logic [LINE_ADDR_W-1:0] line;
  } h2d_req_t;

  typedef struct packed {
    d2h_rsp_op_e           op;
    logic [HOST_TAG_W-1:0] tag;
  } d2h_rsp_t;

  // the tag field holds a link tag, a snoop id or a host tag, by kind
  typedef struct packed {
    d2h_data_kind_e        kind;
    logic [LINK_TAG_W-1:0] tag;
    logic                  beat;
    logic                  poison;
    logic [BEAT_W-1:0]     data;
  } d2h_data_t;

  typedef struct packed {
    h2d_data_kind_e        kind;
    logic [LINK_TAG_W-1:0] tag;
    logic                  beat;
    logic                  poison;
    logic [BEAT_W/8-1:0]   mask;
    logic [BEAT_W-1:0]     data;
  } h2d_data_t;

  // receive buffer depths, the sender's initial credit counts
  localparam int unsigned D2H_REQ_CREDITS = 16;
  localparam int unsigned D2H_RSP_CREDITS = 16;
  localparam int unsigned D2H_SNPRSP_CREDITS = 16;
  localparam int unsigned D2H_DATA_CREDITS = 32;
  localparam int unsigned H2D_RSP_CREDITS = 8;
  localparam int unsigned H2D_SNP_CREDITS = 8;
  localparam int unsigned H2D_DATA_CREDITS = 16;
  localparam int unsigned H2D_REQ_CREDITS = 8;
  localparam int unsigned CREDIT_CNT_W = 6;

  // bounds
  localparam int unsigned SNOOP_BOUND_CYCLES = 40;
  localparam int unsigned MSHR_REUSE_OVERHEAD_CYCLES = 12;

  // bank to host agent: one request header; writeback data goes as beats on sea_ldata_if
  typedef struct packed {
    d2h_req_op_e            op;
    link_tag_t              tag;
    logic [LINE_ADDR_W-1:0] line;
  } bank_lreq_t;

  // bank to host agent: one snoop answer header; forwarded data goes as beats on sea_ldata_if
  typedef struct packed {
    d2h_snprsp_op_e      op;
    logic [SNP_ID_W-1:0] id;
  } bank_snprsp_t;

  // error log
  typedef enum logic [3:0] {
    ERR_NONE       = 4'd0,
    ERR_TAG_CE     = 4'd1,
    ERR_TAG_UE     = 4'd2,
    ERR_DATA_CE    = 4'd3,
    ERR_DATA_UE    = 4'd4,
    ERR_POISON     = 4'd5,
    ERR_PROTOCOL   = 4'd6,
    ERR_DECODE     = 4'd7,
    ERR_BIAS_TABLE = 4'd8
  } err_type_e;

  typedef struct packed {
    err_type_e              kind;
    logic [LINE_ADDR_W-1:0] line;
    logic [BANK_IDX_W-1:0]  bank;
    logic [SET_IDX_W-1:0]   set;
    logic [WAY_IDX_W-1:0]   way;
    logic [WORD_IDX_W-1:0]  word;
    logic [7:0]             syndrome;
    // further events of the same lookup: tag errors in other ways of its set
    logic [WAY_IDX_W:0]     more_ce;
    logic [WAY_IDX_W:0]     more_ue;
  } err_report_t;

  typedef enum logic {
    INJ_TAG  = 1'b0,
    INJ_DATA = 1'b1
  } inj_target_e;

  typedef struct packed {
    logic                  arm;
    inj_target_e           target;
    logic                  double_bit;
    logic                  both_copies;
    logic [BANK_IDX_W-1:0] bank;
    logic [WORD_IDX_W-1:0] word;
    logic [6:0]            bit0;
    logic [6:0]            bit1;
  } inj_cfg_t;

  // address windows in 4 KiB pages, base inclusive, limit exclusive
  typedef struct packed {
    logic [PAGE_W-1:0] base;
    logic [PAGE_W-1:0] limit;
  } window_t;

  // event pulses counted in the registers
  typedef struct packed {
    logic hit;
    logic miss;
    logic snoop;
    logic writeback;
    logic retry;
  } bank_events_t;

  // register map, byte offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG0 = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG1 = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_SWEEP = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_HOST_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_HOST_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_HOST_LIMIT_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_HOST_LIMIT_HI = 12'h02c;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_BASE_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_BASE_HI = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_LIMIT_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_LIMIT_HI = 12'h03c;
  localparam logic [APB_ADDR_W-1:0] REG_BIAS_BASE_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_BIAS_BASE_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_PF_CTRL = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_PF_DISTANCE = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_CMD = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_ADDR_LO = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_ADDR_HI = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_LINES = 12'h06c;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_SETWAY = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_STATUS = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_FLIP_CMD = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_FLIP_PAGE_LO = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_FLIP_PAGE_HI = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_FLIP_STATUS = 12'h08c;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_TYPE = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h10c;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LOC = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_SYNDROME = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_CE_COUNT = 12'h118;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_UE_COUNT = 12'h11c;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INJECT = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h130;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h134;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CTRL = 12'h1fc;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HIT = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_MISS = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SNOOP = 12'h208;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_WRITEBACK = 12'h20c;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RETRY = 12'h210;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PF_ISSUED = 12'h220;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PF_USED = 12'h224;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PF_LATE = 12'h228;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PF_UNUSED = 12'h22c;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DEMAND_MISS = 12'h230;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_LAT_HIDDEN = 12'h234;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PF_DROPPED = 12'h238;

  localparam logic [31:0] SEA_ID_VALUE = 32'h5EAC_0001;

  // maintenance command fields
  typedef enum logic [1:0] {
    MAINT_NONE      = 2'd0,
    MAINT_CLEAN     = 2'd1,
    MAINT_INV       = 2'd2,
    MAINT_CLEAN_INV = 2'd3
  } maint_op_e;

  // who issued a line operation
  typedef enum logic [1:0] {
    OP_SRC_MAINT     = 2'd0,
    OP_SRC_FLIP_SW   = 2'd1,
    OP_SRC_FLIP_HOST = 2'd2
  } op_src_e;

  // one line operation into a bank, by line address or by set and way
  typedef struct packed {
    maint_op_e              kind;
    logic                   by_setway;
    logic [LINE_ADDR_W-1:0] line;
    logic [SET_IDX_W-1:0]   set;
    logic [WAY_IDX_W-1:0]   way;
    op_src_e                source;
  } line_op_t;

  // hamming bits plus overall parity
  function automatic int unsigned secded_check_bits(int unsigned data_bits);
    int unsigned hamming;
    hamming = 1;
    while ((1 << hamming) < data_bits + hamming + 1) begin
      hamming++;
    end
    return hamming + 1;
  endfunction

  function automatic int unsigned sets_per_bank(int unsigned capacity, int unsigned ways,
                                                int unsigned banks);
    return capacity / LINE_BYTES / ways / banks;
  endfunction

  function automatic int unsigned tag_bits(int unsigned capacity, int unsigned ways);
    return LINE_ADDR_W - $clog2(capacity / LINE_BYTES / ways);
  endfunction

endpackage
