module sea_pf_stride
  import sea_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter  int unsigned BANKS          = 4,
    parameter  int unsigned STRIDE_ENGINES = 16,
    localparam int unsigned ENGINE_W       = $clog2(STRIDE_ENGINES)
) (
    input logic               clk,
    input logic               rst_n,
          sea_train_if.pf     train  [BANKS],
          sea_pf_req_if.src   pf     [BANKS],
          sea_pf_use_if.src   use_out,
          sea_pf_ctrl_if.unit ctrl
);

  localparam int unsigned ENGINES = STRIDE_ENGINES;

  typedef enum logic [1:0] {
    ACTION_NONE  = 2'd0,
    ACTION_HIT   = 2'd1,
    ACTION_ALLOC = 2'd2,
    ACTION_PEM   = 2'd3
  } action_e;

  // fields the state stage reads and writes
  typedef struct packed {
    engine_state_e          state;
    logic [STREAM_ID_W-1:0] stream;
    logic [STRIDE_W-1:0]    stride;
    logic [LINE_ADDR_W-1:0] last;
    logic [LINE_ADDR_W-1:0] predicted;
    logic [TIMESTAMP_W-1:0] birth;
    logic [TIMESTAMP_W-1:0] death;
    logic [LENGTH_W-1:0]    length;
    logic [CYCLE_W-1:0]     last_cycle;
  } engine_t;

  typedef struct packed {
    logic                  valid;
    logic [INTERVAL_W-1:0] value;
  } interval_t;

  pf_ctrl_t                    cfg;
  logic                        taken_valid;
  train_t                      taken;
  logic      [TIMESTAMP_W-1:0] timestamp;
  logic      [  LATENCY_W-1:0] latency;
  logic      [    CYCLE_W-1:0] cycle;

  engine_t                     engine      [ENGINES];
  interval_t                   interval    [ENGINES];
  logic      [  DENSITY_W-1:0] density     [ENGINES];
  logic      [    AHEAD_W-1:0] reach       [ENGINES];
  logic      [    AHEAD_W-1:0] ahead       [ENGINES];
  logic      [    ENGINES-1:0] allocated;
  logic                        min_valid;
  logic      [   ENGINE_W-1:0] min_index;

  assign cfg = ctrl.fields;
  assign ctrl.latency = latency;

  sea_pf_train_front #(
      .BANKS(BANKS)
  ) u_front (
      .clk        (clk),
      .rst_n      (rst_n),
      .train      (train),
      .use_out    (use_out),
      .taken_valid(taken_valid),
      .taken      (taken),
      .timestamp  (timestamp),
      .count      (ctrl.count),
      .latency    (latency)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  // lowest density among allocated engines
  engine_state_e                   engine_state [ENGINES];
  logic          [STREAM_ID_W-1:0] engine_stream[ENGINES];

  for (genvar e = 0; e < ENGINES; e++) begin : g_allocated
    assign allocated[e] = (engine[e].state != ENGINE_OFF);
    assign engine_state[e] = engine[e].state;
    assign engine_stream[e] = engine[e].stream;
  end

  sea_pf_min_tree #(
      .N(ENGINES)
  ) u_min_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .candidate(allocated),
      .density  (density),
      .min_valid(min_valid),
      .min_index(min_index)
  );

  // lookup stage
  logic                      t2_valid;
  action_e                   t2_action;
  logic    [   ENGINE_W-1:0] t2_index;
  train_t                    t2_event;
  logic    [TIMESTAMP_W-1:0] t2_timestamp;
  engine_t                   t2_snapshot;

  logic    [    ENGINES-1:0] key_hit;
  logic    [    ENGINES-1:0] free;
  logic    [   ENGINE_W-1:0] hit_index;
  logic    [   ENGINE_W-1:0] free_index;
  logic                      forward;
  logic                      t2_allocates;
  logic                      t2_keeps_stream;
  logic                      stride_event;
  action_e                   action;
  logic    [   ENGINE_W-1:0] index;

  always_comb begin
    hit_index  = '0;
    free_index = '0;
    for (int e = 0; e < ENGINES; e++) begin
      key_hit[e] = allocated[e] && (engine[e].stream == taken.stream);
      free[e] = !allocated[e] && !(t2_allocates && (t2_index == ENGINE_W'(e)));
      hit_index |= key_hit[e] ? ENGINE_W'(e) : '0;
    end
    for (int e = ENGINES - 1; e >= 0; e--) begin
      if (free[e]) free_index = ENGINE_W'(e);
    end
  end

  assign forward = t2_keeps_stream && (t2_event.stream == taken.stream);
  assign stride_event = (taken.kind == TRAIN_MISS) || (taken.source == PF_SRC_STRIDE);

  always_comb begin
    action = ACTION_NONE;
    index  = '0;
    if (taken_valid && cfg.stride_en && stride_event) begin
      if (forward) begin
        action = ACTION_HIT;
        index  = t2_index;
      end else if (key_hit != '0) begin
        action = ACTION_HIT;
        index  = hit_index;
      end else if (taken.kind != TRAIN_MISS) begin
        action = ACTION_NONE;
      end else if (free != '0) begin
        action = ACTION_ALLOC;
        index  = free_index;
      end else if (min_valid) begin
        action = ACTION_PEM;
        index  = min_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t2_valid     <= 1'b0;
      t2_action    <= ACTION_NONE;
      t2_index     <= '0;
      t2_event     <= '0;
      t2_timestamp <= '0;
      t2_snapshot  <= '0;
    end else begin
      t2_valid     <= (action != ACTION_NONE);
      t2_action    <= action;
      t2_index     <= index;
      t2_event     <= taken;
      t2_timestamp <= timestamp;
      t2_snapshot  <= engine[index];
    end
  end

  // state stage
  logic                         write_valid;
  logic       [   ENGINE_W-1:0] write_index;
  engine_t                      write_record;
  engine_t                      current;
  engine_t                      next;
  fsm_event_e                   fsm_event;
  logic                         predicted_hit;
  logic       [LINE_ADDR_W-1:0] difference;
  logic                         stride_fits;
  logic       [LINE_ADDR_W-1:0] stride_long;
  logic       [LINE_ADDR_W-1:0] predicted_keep;
  logic       [LINE_ADDR_W-1:0] predicted_measured;
  logic       [LINE_ADDR_W-1:0] predicted_guess;
  logic       [TIMESTAMP_W-1:0] since_death;
  logic                         affine;
  logic                         t2_write;
  logic                         access;
  logic                         new_stream;
  logic                         restart;
  logic                         consume;
  logic       [    CYCLE_W-1:0] sample;

  assign current = (write_valid && (write_index == t2_index)) ? write_record : t2_snapshot;

  // an engine freed by the event just before is taken by a miss that found it stale
  assign t2_allocates = t2_valid && cfg.stride_en && ((t2_action == ACTION_ALLOC)
      || ((current.state == ENGINE_OFF) && (t2_event.kind == TRAIN_MISS)));
  assign t2_keeps_stream = t2_allocates
      || (t2_valid && (t2_action == ACTION_HIT) && (current.state != ENGINE_OFF));
  assign predicted_hit = (t2_event.line == current.predicted);
  assign difference = t2_event.line - current.last;
  assign stride_fits = (difference != '0)
      && ((difference[LINE_ADDR_W-1:STRIDE_W-1] == '0)
      || (difference[LINE_ADDR_W-1:STRIDE_W-1] == '1));
  assign stride_long = LINE_ADDR_W'(signed'(current.stride));
  assign predicted_keep = t2_event.line + stride_long;
  assign predicted_measured = (t2_event.line << 1) - current.last;
  assign predicted_guess = t2_event.line + 1'b1;
  assign since_death = t2_timestamp - current.death;
  assign affine = (since_death <= TIMESTAMP_W'(cfg.affinity));
  assign sample = cycle - current.last_cycle;

  always_comb begin
    case (t2_event.kind)
      TRAIN_MISS: fsm_event = predicted_hit ? FSM_MP : FSM_MU;
      TRAIN_UNUSED: fsm_event = FSM_PV;
      default: fsm_event = FSM_PU;
    endcase
    if (t2_action == ACTION_PEM) fsm_event = FSM_PEM;
  end

  always_comb begin
    next       = current;
    t2_write   = 1'b0;
    access     = 1'b0;
    new_stream = 1'b0;
    restart    = 1'b0;
    consume    = 1'b0;
    if (t2_valid && cfg.stride_en) begin
      if (t2_allocates) begin
        t2_write = 1'b1;
        new_stream = 1'b1;
        next.state = ENGINE_SD;
        next.stream = t2_event.stream;
        next.stride = STRIDE_W'(1);
        next.last = t2_event.line;
        next.predicted = predicted_guess;
      end else if (current.state != ENGINE_OFF) begin
        t2_write   = 1'b1;
        next.state = next_state(current.state, fsm_event, affine);
        case (current.state)
          ENGINE_SD, ENGINE_TC: begin
            if (fsm_event == FSM_MP) begin
              access  = 1'b1;
              restart = 1'b1;
            end else if (fsm_event == FSM_MU) begin
              next.death = t2_timestamp;
              next.last  = t2_event.line;
              if (stride_fits) begin
                next.stride    = difference[STRIDE_W-1:0];
                next.predicted = predicted_measured;
              end else begin
                next.predicted = predicted_keep;
              end
            end
          end
          ENGINE_AFD: begin
            if (fsm_event inside {FSM_MP, FSM_MU}) begin
              if (affine) begin
                // affinity keeps the old stride and its interval
                new_stream = 1'b1;
                restart = 1'b1;
                next.last = t2_event.line;
                next.predicted = predicted_keep;
              end else begin
                new_stream = 1'b1;
                next.stride = STRIDE_W'(1);
                next.last = t2_event.line;
                next.predicted = predicted_guess;
              end
            end else if (fsm_event == FSM_PU) begin
              access  = 1'b1;
              restart = 1'b1;
            end
          end
          default: begin
            if (fsm_event == FSM_MP) begin
              access  = 1'b1;
              restart = 1'b1;
            end else if (fsm_event == FSM_PU) begin
              access  = 1'b1;
              consume = 1'b1;
            end
          end
        endcase
        if (access) begin
          next.last       = t2_event.line;
          next.predicted  = predicted_keep;
          next.death      = t2_timestamp;
          next.length     = (current.length == '1) ? current.length : current.length + 1'b1;
          next.last_cycle = cycle;
        end
      end
      if (new_stream) begin
        next.birth      = t2_timestamp;
        next.death      = t2_timestamp;
        next.length     = LENGTH_W'(1);
        next.last_cycle = cycle;
      end
    end
  end

  // one register per engine, so the table is matched all at once and never taken for a memory
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    engine_t record;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        record <= '0;
      end else if (!cfg.stride_en) begin
        record.state <= ENGINE_OFF;
      end else if (t2_write && (t2_index == ENGINE_W'(e))) begin
        record <= next;
      end
    end

    assign engine[e] = record;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid  <= 1'b0;
      write_index  <= '0;
      write_record <= '0;
    end else if (!cfg.stride_en) begin
      write_valid <= 1'b0;
    end else begin
      write_valid  <= t2_write;
      write_index  <= t2_index;
      write_record <= next;
    end
  end

  // interval stage
  logic                        t3_valid;
  logic      [   ENGINE_W-1:0] t3_index;
  logic                        t3_access;
  logic                        t3_new_stream;
  logic                        t3_keep_interval;
  logic      [    CYCLE_W-1:0] t3_sample;
  interval_t                   t3_interval;
  logic      [TIMESTAMP_W-1:0] t3_birth;
  logic      [TIMESTAMP_W-1:0] t3_death;
  logic      [   LENGTH_W-1:0] t3_length;
  logic                        interval_write_valid;
  logic      [   ENGINE_W-1:0] interval_write_index;
  interval_t                   interval_write;
  interval_t                   interval_old;
  interval_t                   interval_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t3_valid         <= 1'b0;
      t3_index         <= '0;
      t3_access        <= 1'b0;
      t3_new_stream    <= 1'b0;
      t3_keep_interval <= 1'b0;
      t3_sample        <= '0;
      t3_interval      <= '0;
      t3_birth         <= '0;
      t3_death         <= '0;
      t3_length        <= '0;
    end else begin
      t3_valid         <= t2_write;
      t3_index         <= t2_index;
      t3_access        <= access;
      t3_new_stream    <= new_stream;
      t3_keep_interval <= restart && new_stream;
      t3_sample        <= sample;
      t3_interval      <= interval[t2_index];
      t3_birth         <= next.birth;
      t3_death         <= next.death;
      t3_length        <= next.length;
    end
  end

  assign interval_old = (interval_write_valid && (interval_write_index == t3_index)) ?
      interval_write : t3_interval;

  always_comb begin
    interval_new = interval_old;
    if (t3_new_stream && !t3_keep_interval) begin
      interval_new = '0;
    end else if (t3_access && !interval_old.valid) begin
      interval_new.valid = 1'b1;
      interval_new.value = {t3_sample, 3'b000};
    end else if (t3_access) begin
      interval_new.value = interval_old.value + INTERVAL_W'(t3_sample)
          - INTERVAL_W'(interval_old.value[INTERVAL_W-1:3]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        interval[e] <= '0;
      end
      interval_write_valid <= 1'b0;
      interval_write_index <= '0;
      interval_write       <= '0;
    end else begin
      if (t3_valid) begin
        interval[t3_index] <= interval_new;
      end
      interval_write_valid <= t3_valid;
      interval_write_index <= t3_index;
      interval_write       <= interval_new;
    end
  end

  // density and distance stage
  logic                        t4_valid;
  logic      [   ENGINE_W-1:0] t4_index;
  logic      [TIMESTAMP_W-1:0] t4_age;
  logic      [   LENGTH_W-1:0] t4_length;
  interval_t                   t4_interval;
  logic      [  DENSITY_W-1:0] log_length;
  logic      [  DENSITY_W-1:0] log_age;
  logic      [    DENSITY_W:0] log_gap;
  logic      [  DENSITY_W-1:0] density_new;
  logic      [    CYCLE_W-1:0] access_interval;
  logic      [    CYCLE_W+2:0] multiple        [1:6];
  logic      [    AHEAD_W-1:0] distance;
  logic      [    AHEAD_W-1:0] reach_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t4_valid    <= 1'b0;
      t4_index    <= '0;
      t4_age      <= '0;
      t4_length   <= '0;
      t4_interval <= '0;
    end else begin
      t4_valid    <= t3_valid;
      t4_index    <= t3_index;
      t4_age      <= t3_death - t3_birth + 1'b1;
      t4_length   <= t3_length;
      t4_interval <= interval_new;
    end
  end

  // density as 255 + log l - log a in eighths, clamped at zero
  assign log_length = log_code(TIMESTAMP_W'(t4_length));
  assign log_age = log_code(t4_age);
  assign log_gap = {1'b0, log_age} - {1'b0, log_length};
  assign density_new = log_gap[DENSITY_W] ? '1 : ~log_gap[DENSITY_W-1:0];

  // smallest d with d times the interval at least the latency, from shifted sums
  assign access_interval = t4_interval.value[INTERVAL_W-1:3];
  assign multiple[1] = (CYCLE_W + 3)'(access_interval);
  assign multiple[2] = multiple[1] << 1;
  assign multiple[3] = multiple[2] + multiple[1];
  assign multiple[4] = multiple[1] << 2;
  assign multiple[5] = multiple[4] + multiple[1];
  assign multiple[6] = multiple[4] + multiple[2];

  always_comb begin
    distance = AHEAD_W'(6);
    for (int d = 6; d >= 1; d--) begin
      if (multiple[d] >= (CYCLE_W + 3)'(latency)) distance = AHEAD_W'(d);
    end
    if (!t4_interval.valid) distance = AHEAD_W'(1);
    reach_new = (6'(distance) > cfg.distance_max) ? AHEAD_W'(cfg.distance_max) : distance;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        density[e] <= '0;
        reach[e]   <= '0;
      end
    end else if (t4_valid) begin
      density[t4_index] <= density_new;
      reach[t4_index]   <= reach_new;
    end
  end

  // prefetch issue
  logic    [ ENGINES-1:0] in_flight;
  logic    [STRIDE_W-1:0] engine_stride[ENGINES];
  logic    [   BANKS-1:0] pf_valid;
  logic    [   BANKS-1:0] pf_ready;
  pf_req_t                pf_req       [  BANKS];

  for (genvar e = 0; e < ENGINES; e++) begin : g_in_flight
    assign in_flight[e] = (t2_valid && (t2_index == ENGINE_W'(e)))
        || (t3_valid && (t3_index == ENGINE_W'(e))) || (t4_valid && (t4_index == ENGINE_W'(e)));
    assign engine_stride[e] = engine[e].stride;
  end

  sea_pf_stride_issue #(
      .BANKS  (BANKS),
      .ENGINES(ENGINES)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (cfg.stride_en),
      .engine_state (engine_state),
      .engine_stream(engine_stream),
      .engine_stride(engine_stride),
      .reach        (reach),
      .in_flight    (in_flight),
      .command_valid(t2_write),
      .command_index(t2_index),
      .restart      (restart),
      .consume      (consume),
      .restart_line (predicted_keep),
      .ahead        (ahead),
      .pf           (pf)
  );

  // views for the checker
  for (genvar b = 0; b < BANKS; b++) begin : g_pf_view
    assign pf_valid[b] = pf[b].valid;
    assign pf_ready[b] = pf[b].ready;
    assign pf_req[b]   = pf[b].req;
  end

endmodule
