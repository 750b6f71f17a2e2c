package sea_pf_pkg;
  import sea_pkg::*;

  localparam int unsigned TIMESTAMP_W = 24;
  localparam int unsigned LENGTH_W = 16;
  localparam int unsigned STRIDE_W = 16;
  localparam int unsigned CYCLE_W = 16;
  localparam int unsigned INTERVAL_W = CYCLE_W + 3;
  localparam int unsigned LATENCY_W = 16;
  localparam int unsigned DENSITY_W = 8;
  localparam int unsigned LOG_FRACTION_W = 3;
  localparam int unsigned AHEAD_W = 3;
  localparam int unsigned TRAIN_QUEUE_DEPTH = 4;
  localparam int unsigned HINT_QUEUE_PER_PORT = 4;
  localparam int unsigned FRONTIER_DEPTH = 64;
  localparam int unsigned FRONTIER_COUNT_W = $clog2(FRONTIER_DEPTH + 1);
  localparam int unsigned HISTORY_DEPTH = 16;
  localparam int unsigned NODE_SLOTS = 4;
  localparam int unsigned MAX_OFFSETS = 4;
  localparam int unsigned MAX_DEPTH = 15;
  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned WALK_GEN_W = 2;
  localparam int unsigned WALKER_IDX_W = 3;
  localparam int unsigned SLOT_IDX_W = 2;
  localparam int unsigned OFFSET_IDX_W = 2;
  localparam int unsigned POINTER_W = 64;
  localparam int unsigned HINT_W = 256;
  localparam int unsigned COUNT_INCR_W = 4;
  localparam int unsigned HIDDEN_INCR_W = 20;
  localparam int unsigned WORD64_IDX_W = 3;

  // training event kinds reported by a bank
  typedef enum logic [1:0] {
    TRAIN_MISS   = 2'd0,
    TRAIN_MERGE  = 2'd1,
    TRAIN_USE    = 2'd2,
    TRAIN_UNUSED = 2'd3
  } train_kind_e;

  typedef struct packed {
    train_kind_e            kind;
    pf_src_e                source;
    logic [STREAM_ID_W-1:0] stream;
    logic [LINE_ADDR_W-1:0] line;
  } train_t;

  // engine confidence states
  typedef enum logic [3:0] {
    ENGINE_OFF = 4'd0,
    ENGINE_SD  = 4'd1,
    ENGINE_TC  = 4'd2,
    ENGINE_AFD = 4'd3,
    ENGINE_LC1 = 4'd4,
    ENGINE_HC1 = 4'd5,
    ENGINE_HC2 = 4'd6,
    ENGINE_HC4 = 4'd7,
    ENGINE_HC6 = 4'd8
  } engine_state_e;

  // events as the state machine sees them
  typedef enum logic [2:0] {
    FSM_MP  = 3'd0,
    FSM_MU  = 3'd1,
    FSM_PU  = 3'd2,
    FSM_PV  = 3'd3,
    FSM_PEM = 3'd4
  } fsm_event_e;

  // one prefetch request to a bank
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [STREAM_ID_W-1:0] stream;
    pf_src_e                source;
  } pf_req_t;

  typedef struct packed {
    logic [WALKER_IDX_W-1:0] walker;
    logic [WALK_GEN_W-1:0]   gen;
    logic [SLOT_IDX_W-1:0]   slot;
    logic [OFFSET_IDX_W-1:0] index;
  } probe_tag_t;

  // one pointer-word probe to a bank
  typedef struct packed {
    logic [LINE_ADDR_W-1:0]  line;
    logic [WORD64_IDX_W-1:0] word;
    logic [STREAM_ID_W-1:0]  stream;
    probe_tag_t              tag;
  } probe_t;

  typedef enum logic [1:0] {
    ANSWER_OK      = 2'd0,
    ANSWER_POISON  = 2'd1,
    ANSWER_DROPPED = 2'd2
  } answer_status_e;

  typedef struct packed {
    probe_tag_t           tag;
    answer_status_e       status;
    logic [POINTER_W-1:0] word;
  } answer_t;

  // decoded walker hint
  typedef struct packed {
    logic [ADDR_W-1:0]            base;
    logic [MAX_OFFSETS-1:0][15:0] offsets;
    logic [2:0]                   count;
    logic [3:0]                   depth;
    logic [STREAM_ID_W-1:0]       stream;
  } hint_t;

  // register fields the units read
  typedef struct packed {
    logic       stride_en;
    logic       walk_en;
    logic [7:0] reserve;
    logic [7:0] walk_timeout;
    logic [5:0] distance_max;
    logic [7:0] affinity;
    window_t    host_window;
    window_t    dev_window;
  } pf_ctrl_t;

  // per-cycle counter increments
  typedef struct packed {
    logic [COUNT_INCR_W-1:0]  issued;
    logic [COUNT_INCR_W-1:0]  used;
    logic [COUNT_INCR_W-1:0]  late;
    logic [COUNT_INCR_W-1:0]  unused;
    logic [COUNT_INCR_W-1:0]  demand_miss;
    logic [HIDDEN_INCR_W-1:0] hidden;
    logic [COUNT_INCR_W-1:0]  dropped;
  } pf_count_t;

  function automatic logic is_active(engine_state_e state);
    return state >= ENGINE_LC1;
  endfunction

  // prefetches an active state may keep ahead of its stream
  function automatic logic [AHEAD_W-1:0] state_cap(engine_state_e state);
    case (state)
      ENGINE_LC1, ENGINE_HC1: return AHEAD_W'(1);
      ENGINE_HC2: return AHEAD_W'(2);
      ENGINE_HC4: return AHEAD_W'(4);
      ENGINE_HC6: return AHEAD_W'(6);
      default: return '0;
    endcase
  endfunction

  // confidence state machine, affine being the window test of a miss in AFD
  function automatic engine_state_e next_state(engine_state_e state, fsm_event_e event_kind,
                                               logic affine);
    logic down;
    down = (event_kind == FSM_PV) || (event_kind == FSM_MU) || (event_kind == FSM_PEM);
    case (state)
      ENGINE_SD: begin
        case (event_kind)
          FSM_MP:  return ENGINE_LC1;
          FSM_PEM: return ENGINE_TC;
          default: return ENGINE_SD;
        endcase
      end
      ENGINE_TC: begin
        case (event_kind)
          FSM_MP:  return ENGINE_LC1;
          FSM_MU:  return ENGINE_SD;
          FSM_PEM: return ENGINE_OFF;
          default: return ENGINE_TC;
        endcase
      end
      ENGINE_AFD: begin
        case (event_kind)
          FSM_MP, FSM_MU: return affine ? ENGINE_HC1 : ENGINE_SD;
          FSM_PU: return ENGINE_LC1;
          FSM_PEM: return ENGINE_TC;
          default: return ENGINE_AFD;
        endcase
      end
      ENGINE_LC1: return (event_kind == FSM_PU) ? ENGINE_HC1 : down ? ENGINE_AFD : ENGINE_LC1;
      ENGINE_HC1: return (event_kind == FSM_PU) ? ENGINE_HC2 : down ? ENGINE_LC1 : ENGINE_HC1;
      ENGINE_HC2: return (event_kind == FSM_PU) ? ENGINE_HC4 : down ? ENGINE_HC1 : ENGINE_HC2;
      ENGINE_HC4: return (event_kind == FSM_PU) ? ENGINE_HC6 : down ? ENGINE_HC2 : ENGINE_HC4;
      ENGINE_HC6: return down ? ENGINE_HC4 : ENGINE_HC6;
      default: return ENGINE_OFF;
    endcase
  endfunction

  // log2 as leading-one position and the fraction bits below it
  function automatic logic [DENSITY_W-1:0] log_code(logic [TIMESTAMP_W-1:0] value);
    logic [4:0] position;
    logic [TIMESTAMP_W-1:0] normalized;
    position = '0;
    for (int i = 0; i < TIMESTAMP_W; i++) begin
      if (value[i]) position = 5'(i);
    end
    normalized = value << (TIMESTAMP_W - 1 - int'(position));
    return {position, normalized[TIMESTAMP_W-2-:LOG_FRACTION_W]};
  endfunction

  // a page inside the host window or the device window
  function automatic logic in_map(logic [POINTER_W-1:0] pointer, window_t host_window,
                                  window_t dev_window);
    logic [PAGE_W-1:0] page;
    logic in_host;
    logic in_dev;
    page = pointer[ADDR_W-1:PAGE_OFF_W];
    in_host = (page >= host_window.base) && (page < host_window.limit);
    in_dev = (page >= dev_window.base) && (page < dev_window.limit);
    return (pointer[POINTER_W-1:ADDR_W] == '0) && (in_host || in_dev);
  endfunction

endpackage
