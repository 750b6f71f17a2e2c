package sea_devmem_pkg;
  import sea_pkg::*;

  // flip contexts
  localparam int unsigned FLIP_CONTEXTS = 2;
  localparam int unsigned CONTEXT_SW = 0;
  localparam int unsigned CONTEXT_HOST = 1;

  // bias table: one 64-bit word per 64 pages, 2^24 pages of device memory
  localparam int unsigned TABLE_WORD_W = 64;
  localparam int unsigned TABLE_WORD_BYTES = TABLE_WORD_W / 8;
  localparam int unsigned TABLE_WORD_IDX_W = 3;
  localparam int unsigned DEV_PAGE_W = DEV_MEM_MAX_BYTES_LOG2 - PAGE_OFF_W;
  localparam int unsigned PAGE_BIT_W = 6;
  localparam int unsigned LINE_IN_PAGE_W = PAGE_OFF_W - LINE_OFF_W;
  localparam int unsigned TABLE_ENTRY_W = DEV_PAGE_W - PAGE_BIT_W;

  // bias cache: 1,024 entries, four ways
  localparam int unsigned BIAS_WAYS = 4;
  localparam int unsigned BIAS_WAY_W = 2;
  localparam int unsigned BIAS_SETS = BIAS_CACHE_ENTRIES / BIAS_WAYS;
  localparam int unsigned BIAS_SET_W = 8;
  localparam int unsigned BIAS_TAG_W = TABLE_ENTRY_W - BIAS_SET_W;

  // pages whose table read failed, held in host bias
  localparam int unsigned FAILED_PAGES = 4;

  // host request queue, one slot per h2d REQ credit
  localparam int unsigned HOST_SLOTS = H2D_REQ_CREDITS;
  localparam int unsigned HOST_SLOT_W = 3;
  localparam int unsigned HOST_TAGS = 2 ** HOST_TAG_W;

  // order stamps of device memory writes, wider than twice the writes pending
  localparam int unsigned WRITE_SEQ_W = 8;

  // write sources
  typedef enum logic [1:0] {
    WSRC_VICTIM = 2'd0,
    WSRC_HOST   = 2'd1,
    WSRC_TABLE  = 2'd2
  } write_source_e;

  // read sources
  typedef enum logic [1:0] {
    RSRC_FILL  = 2'd0,
    RSRC_HOST  = 2'd1,
    RSRC_TABLE = 2'd2
  } read_source_e;

  // bias lookups by requester
  typedef enum logic [1:0] {
    BSRC_BANK    = 2'd0,
    BSRC_HOST    = 2'd1,
    BSRC_CONTEXT = 2'd2
  } bias_source_e;

  typedef struct packed {
    bias_source_e          source;
    logic [BANK_IDX_W-1:0] bank;
    logic [MSHR_IDX_W-1:0] id;
    logic [PAGE_W-1:0]     page;
    logic                  update;
    logic                  value;
  } bias_request_t;

endpackage
