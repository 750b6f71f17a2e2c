module sea_bank_decide
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned BANK_INDEX = 0,
    parameter  int unsigned SETS       = 256,
    parameter  int unsigned WAYS       = 8,
    parameter  int unsigned BANKS      = 4,
    parameter  int unsigned FILLS      = 10,
    parameter  bit          DEVICE_MEM = 1'b0,
    localparam int unsigned SET_W      = $clog2(SETS),
    localparam int unsigned WAY_W      = $clog2(WAYS),
    localparam int unsigned BANK_W     = $clog2(BANKS),
    localparam int unsigned TAG_W      = LINE_ADDR_W - SET_W - BANK_W
) (
    // the s3 op and its tag view
    input logic                              s3_valid,
    input pipe_op_t                          s3_op,
    input tag_entry_t [            WAYS-1:0] s3_entries,
    input logic       [            WAYS-2:0] s3_plru,
    input logic                              s3_error,
    input logic                              s3_error_repair,
    input logic       [            WAYS-1:0] s3_repair_ways,
    input tag_entry_t [            WAYS-1:0] s3_repair_entries,
    input logic       [            WAYS-1:0] s3_error_ue_ways,
    input logic                              s3_error_uncorrectable,
    input logic       [           WAY_W-1:0] s3_error_way,
    // verilator lint_off UNUSEDSIGNAL
    // only the tag of the reported way is read, for its line
    input tag_entry_t                        s3_error_entry,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [                 7:0] s3_error_syndrome,
    // precomputed in s2
    input logic                              s3_hit,
    input logic       [           WAY_W-1:0] s3_hit_way,
    input tag_entry_t                        s3_hit_entry,
    input logic                              s3_victim_valid,
    input logic       [           WAY_W-1:0] s3_victim_way,
    input logic                              s3_victim_busy,
    input tag_entry_t                        s3_victim_entry,
    input logic                              s3_owner_found,
    input owner_t                            s3_owner,
    input logic       [      FILL_IDX_W-1:0] s3_fill_snoop_index,
    input logic       [    VICTIM_IDX_W-1:0] s3_victim_snoop_index,
    input logic                              s3_entry_stale,

    // s2's choices confirmed against the live flags
    input logic                  owner_changed,
    input logic                  fill_snoop_found,
    input logic                  victim_found,
    input logic                  held,
    input logic [FILL_IDX_W-1:0] held_fill,
    input logic                  order_blocked,
    // the owner found is a closed victim entry, which takes no waiters
    input logic                  owner_closed,
    input logic                  flip_passes,
    input logic                  rmw_room,
    input logic                  upgrade_busy,

    // owners and resources
    input logic [           FILLS-1:0]                 fill_granted,
    input logic [           FILLS-1:0]                 fill_upgrade,
    input logic [           FILLS-1:0]                 fill_copy_lost,
    input logic                                        fill_available,
    input logic [      FILL_IDX_W-1:0]                 fill_index,
    input logic [VICTIMS_PER_BANK-1:0]                 victim_snooped,
    input logic                                        victim_available,
    // some victim entry is free, though s3 may not count on it
    input logic                                        victim_free,
    input logic [    VICTIM_IDX_W-1:0]                 victim_index,
    input logic                                        mshr_available,

    // data stages and array writes
    input logic                       force_slot,
    input logic                       install_fire,
    // same-line work in s4 to s6 or the write queue
    input logic                       line_busy,
    input logic                       s6_tag_write,
    // the s3 op's store data is not being read from the wait buffer this cycle
    input logic                       payload_hold,
    // a tag write of s3's output register to the s3 op's set, not yet in its registers
    input logic write_pending,

    output logic stall,
    output logic kill,
    output resource_t kill_resource,

    output logic      cmd_valid,
    output data_cmd_t cmd,

    output logic                   tag_write_valid,
    output logic       [ WAYS-1:0] tag_write_ways,
    output tag_entry_t [ WAYS-1:0] tag_write_entries,
    output logic                   plru_write_valid,
    output logic       [ WAYS-2:0] plru_write_bits,

    output logic                           fill_alloc_valid,
    output logic        [  FILL_IDX_W-1:0] fill_alloc_index,
    output logic                           fill_reuse_valid,
    output logic        [       WAY_W-1:0] fill_alloc_way,
    output logic                           fill_alloc_upgrade,
    output logic                           mshr_alloc_valid,
    output d2h_req_op_e                    mshr_alloc_op,
    output logic                           victim_alloc_valid,
    output logic        [ LINE_ADDR_W-1:0] victim_alloc_line,
    output logic                           victim_reuse_valid,
    output logic        [VICTIM_IDX_W-1:0] victim_alloc_index,
    output logic                           splice_valid,
    output logic        [    FILL_IDX_W:0] splice_owner,

    output logic                  append_valid,
    output logic [  FILL_IDX_W:0] append_owner,
    output logic [WAIT_IDX_W-1:0] append_index,
    // a flip's operation joins at the front of the list, with the same owner and entry
    output logic                  front_join_valid,

    output logic                    park_valid,
    output logic [  FILL_IDX_W-1:0] park_index,
    output logic                    lost_valid,
    output logic [  FILL_IDX_W-1:0] lost_index,
    output logic                    victim_snooped_valid,
    output logic [VICTIM_IDX_W-1:0] victim_snooped_index,
    output logic                    snoop_retry_valid,

    output logic        event_hit,
    output logic        event_miss,
    output logic        err_valid,
    output err_report_t err,

    // line operations: the victim entry of a writeback they cause, and a set/way tag read
    output logic                         victim_alloc_clean,
    output logic                         victim_alloc_op,
    output op_src_e                      victim_alloc_source,
    output logic                         setway_found,
    output logic       [LINE_ADDR_W-1:0] setway_line,
    output logic                         setway_retry,
    output logic                         setway_finish,
    // prefetches and probes: more than the reserve of mshrs free, and the prefetch fill
    // entries no demand has joined yet
    input  logic                         pf_room,
    input  logic       [      FILLS-1:0] fill_pf_open,
    output logic                         pf_issue,
    output logic                         pf_drop,
    output logic                         event_demand_miss,
    output logic                         event_merge,
    output logic       [      FILLS-1:0] event_merge_fill,
    output logic                         event_use,
    output logic                         event_unused,
    output tag_entry_t                   event_entry,
    output logic       [LINE_ADDR_W-1:0] event_line,

    // d build: fill and victim entries of device-bias lines, and the bias of the line a victim
    // entry allocated here takes
    input  logic [                        FILLS-1:0] fill_device_bias,
    input  logic [             VICTIMS_PER_BANK-1:0] victim_device_bias,
    output logic                                     victim_alloc_device_bias
);

  localparam int unsigned FILL_W = $clog2(FILLS);

  logic        [ LINE_ADDR_W-1:0] line;
  logic        [       SET_W-1:0] set;
  logic                           owner_found;
  owner_t                         owner;
  logic        [  FILL_IDX_W-1:0] fill_snoop_index;
  logic        [VICTIM_IDX_W-1:0] victim_found_index;

  logic                           hit;
  logic        [       WAY_W-1:0] hit_way;
  tag_entry_t                     hit_entry;
  logic                           way_available;
  logic        [       WAY_W-1:0] victim_way;
  // verilator lint_off UNUSEDSIGNAL
  // victim choice reads only the state, tag and poison of the way
  tag_entry_t                     victim_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic        [ LINE_ADDR_W-1:0] evicted_line;
  logic        [       WAY_W-1:0] touch_way;
  logic        [        WAYS-2:0] touched_bits;
  // verilator lint_off UNUSEDSIGNAL
  // the victim is chosen in s2; this tree only marks the touched way
  logic                           touch_tree_valid;
  logic        [       WAY_W-1:0] touch_tree_way;
  // verilator lint_on UNUSEDSIGNAL

  logic                           reuse_origin;
  logic                           fill_reuse;
  logic                           fill_room;
  logic        [  FILL_IDX_W-1:0] fill_target;
  logic                           want_reuse;

  // decision before the stall gate
  logic                           want_kill;
  resource_t                      want_resource;
  logic                           want_rmw_slot;
  logic                           want_cmd;
  data_cmd_t                      want_cmd_fields;
  logic                           want_tag;
  logic        [       WAY_W-1:0] want_tag_way;
  tag_entry_t                     want_tag_entry;
  logic                           want_plru;
  logic                           want_fill;
  logic                           want_fill_upgrade;
  logic        [       WAY_W-1:0] want_fill_way;
  logic                           want_mshr;
  d2h_req_op_e                    want_mshr_op;
  logic                           want_victim;
  logic                           want_join;
  owner_t                         want_join_owner;
  logic                           want_park;
  logic        [  FILL_IDX_W-1:0] want_park_index;
  logic                           want_lost;
  logic                           want_victim_snooped;
  logic                           want_snoop_retry;
  logic                           want_hit_event;
  logic                           want_miss_event;
  logic                           want_protocol_error;
  logic                           line_op;
  logic                           flip_op;
  logic                           install_hold;
  logic                           want_victim_clean;
  logic                           want_setway_found;
  logic                           want_setway_retry;
  logic        [       WAY_W-1:0] setway_way;
  // verilator lint_off UNUSEDSIGNAL
  // a set/way read needs only the state and the tag
  tag_entry_t                     setway_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic                           want_pf_drop;
  logic                           want_use;

  logic        [        WAYS-1:0] repair_ways;
  logic        [ WAY_IDX_W:0] repaired_ce;
  logic        [ WAY_IDX_W:0] repaired_ue;

  logic                           is_prefetch;
  logic                           is_probe;
  logic                           is_demand;
  logic                           reentry;

  function automatic logic [LINE_ADDR_W-1:0] line_of(input logic [TAG_W-1:0] tag,
                                                     input logic [SET_W-1:0] set_index);
    logic [LINE_ADDR_W-1:0] result;
    result = (LINE_ADDR_W'(tag) << (SET_W + BANK_W))
             | (LINE_ADDR_W'(set_index) << BANK_W) | LINE_ADDR_W'(BANK_INDEX);
    return result;
  endfunction

  assign line = s3_op.req.line;
  assign set = line[BANK_W+:SET_W];

  assign is_prefetch = s3_op.req.op == REQ_PREFETCH;
  assign is_probe = s3_op.req.op == REQ_PROBE;
  assign is_demand = s3_op.req.op inside {REQ_LOAD, REQ_STORE, REQ_AMO};
  // a request leaving a wait list was counted as it joined, so it counts no hit or miss again
  assign reentry = s3_op.source == SRC_REENTRY;
  // line operations and the way a set/way one reads
  always_comb begin
    line_op      = s3_op.kind == OP_PORT && is_line_op(s3_op.req.op);
    setway_way   = s3_op.scrub_way[WAY_W-1:0];
    setway_entry = s3_entries[setway_way];
  end

  assign flip_op = DEVICE_MEM && line_op && op_src_e'(s3_op.req.port[1:0]) != OP_SRC_MAINT;

  assign owner_found = s3_owner_found;
  assign owner = s3_owner;
  assign fill_snoop_index = s3_fill_snoop_index;
  assign victim_found_index = s3_victim_snoop_index;

  assign hit = s3_hit;
  assign hit_way = s3_hit_way;
  assign hit_entry = s3_hit_entry;
  assign way_available = s3_victim_valid;
  assign victim_way = s3_victim_way;
  assign victim_entry = s3_victim_entry;
  assign touch_way = hit ? hit_way : victim_way;

  sea_plru #(
      .WAYS(WAYS)
  ) u_touch (
      .bits        (s3_plru),
      .eligible    ('1),
      .invalid     ('0),
      .victim_valid(touch_tree_valid),
      .victim_way  (touch_tree_way),
      .touch_way   (touch_way),
      .touched_bits(touched_bits)
  );

  assign evicted_line = line_of(victim_entry.tag[TAG_W-1:0], set);

  always_comb begin
    want_kill                   = 1'b0;
    want_resource               = '0;
    want_rmw_slot               = 1'b0;
    want_cmd                    = 1'b0;
    want_cmd_fields             = '0;
    want_tag                    = 1'b0;
    want_tag_way                = '0;
    want_tag_entry              = '0;
    want_plru                   = 1'b0;
    want_fill                   = 1'b0;
    want_fill_upgrade           = 1'b0;
    want_fill_way               = victim_way;
    want_mshr                   = 1'b0;
    want_mshr_op                = DREQ_RD_SHARED;
    want_victim                 = 1'b0;
    want_reuse                  = 1'b0;
    want_join                   = 1'b0;
    want_join_owner             = owner;
    want_park                   = 1'b0;
    want_park_index             = '0;
    want_lost                   = 1'b0;
    want_victim_snooped         = 1'b0;
    want_snoop_retry            = 1'b0;
    want_hit_event              = 1'b0;
    want_miss_event             = 1'b0;
    want_protocol_error         = 1'b0;
    want_victim_clean           = 1'b0;
    want_setway_found           = 1'b0;
    want_setway_retry           = 1'b0;
    want_pf_drop                = 1'b0;
    want_use                    = 1'b0;

    want_cmd_fields.op          = s3_op;
    want_cmd_fields.set         = SET_IDX_W'(set);
    want_cmd_fields.way         = WAY_IDX_W'(hit_way);
    want_cmd_fields.resp        = RESP_OKAY;
    want_cmd_fields.poison      = hit_entry.poison;
    want_cmd_fields.dirty       = hit_entry.state == MESI_M;
    want_cmd_fields.device_bias = DEVICE_MEM && hit_entry.owner == OWNER_DEVICE;

    // a tag error discards the lookup and rewrites every way that holds one
    if (s3_error_repair) want_tag = 1'b1;

    unique case (s3_op.kind)
      OP_PORT: begin
        if (order_blocked || owner_changed) begin
          want_kill = 1'b1;
        end else if (owner_found && is_prefetch) begin
          // a prefetch of a line already on its way is discarded uncounted
          want_cmd             = 1'b1;
          want_cmd_fields.dop  = DOP_RESPOND;
          want_cmd_fields.resp = RESP_OKAY;
        end else if (owner_found && !flip_passes && owner_closed) begin
          want_kill            = 1'b1;
          want_resource.victim = 1'b1;
        end else if (owner_found && !flip_passes) begin
          want_join       = 1'b1;
          want_miss_event = is_demand && !reentry;
        end else if (s3_error) begin
          want_kill = 1'b1;
        end else if (line_op) begin
          // performed here in the line's order; one without writeback is done from s6, one
          // with it from the WbAck of its victim entry
          want_cmd               = 1'b1;
          want_cmd_fields.dop    = DOP_NONE;
          want_cmd_fields.poison = 1'b0;
          want_cmd_fields.dirty  = 1'b0;
          if (hit && hit_entry.state == MESI_M && s3_op.req.op != REQ_INV) begin
            if (!victim_available && !reuse_origin) begin
              want_cmd      = 1'b0;
              want_kill     = 1'b1;
              want_resource.victim = !victim_free;
            end else begin
              want_victim                  = 1'b1;
              want_victim_clean            = s3_op.req.op == REQ_CLEAN;
              want_reuse                   = !victim_available;
              want_cmd_fields.dop          = DOP_VICTIM;
              want_cmd_fields.array_read   = 1'b1;
              want_cmd_fields.dirty        = 1'b1;
              want_cmd_fields.poison       = hit_entry.poison;
              want_cmd_fields.victim_index = victim_alloc_index;
              want_tag                     = 1'b1;
              want_tag_way                 = hit_way;
              want_tag_entry               = '0;
              if (s3_op.req.op == REQ_CLEAN) begin
                want_tag_entry       = hit_entry;
                want_tag_entry.state = MESI_E;
              end
            end
          end else if (hit && s3_op.req.op != REQ_CLEAN) begin
            want_cmd_fields.poison = hit_entry.poison;
            want_tag               = 1'b1;
            want_tag_way           = hit_way;
            want_tag_entry         = '0;
          end
        end else if (hit && is_prefetch) begin
          want_cmd             = 1'b1;
          want_cmd_fields.dop  = DOP_RESPOND;
          want_cmd_fields.resp = RESP_OKAY;
        end else if (hit) begin
          want_hit_event = is_demand && !reentry;
          want_use       = is_demand && hit_entry.prefetched;
          if (hit_entry.poison) begin
            want_cmd             = 1'b1;
            want_cmd_fields.dop  = DOP_RESPOND;
            want_cmd_fields.resp = RESP_SLVERR;
          end else if (s3_op.req.op == REQ_LOAD || is_probe) begin
            want_cmd                   = 1'b1;
            want_cmd_fields.dop        = DOP_LOAD;
            want_cmd_fields.array_read = 1'b1;
            want_plru                  = 1'b1;
          end else if (s3_op.req.op == REQ_STORE || s3_op.req.op == REQ_AMO) begin
            if (hit_entry.state == MESI_E || hit_entry.state == MESI_M) begin
              want_plru = 1'b1;
              want_cmd  = 1'b1;
              if (hit_entry.state == MESI_E) begin
                want_tag             = 1'b1;
                want_tag_way         = hit_way;
                want_tag_entry       = hit_entry;
                want_tag_entry.state = MESI_M;
              end
              if (s3_op.req.op == REQ_STORE && s3_op.req.whole_words) begin
                want_cmd_fields.dop         = DOP_STORE;
                want_cmd_fields.array_write = 1'b1;
                want_cmd_fields.word_enable = s3_op.req.words;
              end else begin
                want_cmd_fields.dop        = DOP_RMW;
                want_cmd_fields.array_read = 1'b1;
                want_rmw_slot              = 1'b1;
              end
            end else if (mshr_available && fill_room) begin
              // upgrade: the shared copy moves to the fill buffer and the way waits for the grant
              want_hit_event             = 1'b0;
              want_miss_event            = !reentry;
              want_fill                  = 1'b1;
              want_fill_upgrade          = 1'b1;
              want_fill_way              = hit_way;
              want_mshr                  = 1'b1;
              want_mshr_op               = DREQ_UPGRADE;
              want_join                  = 1'b1;
              want_join_owner.victim     = 1'b0;
              want_join_owner.index      = fill_target;
              want_tag                   = 1'b1;
              want_tag_way               = hit_way;
              want_tag_entry             = '0;
              want_cmd                   = 1'b1;
              want_cmd_fields.dop        = DOP_UPGRADE;
              want_cmd_fields.array_read = 1'b1;
              want_cmd_fields.fill_index = fill_target;
            end else begin
              want_kill            = 1'b1;
              want_resource.mshr   = !mshr_available;
              want_resource.fill   = !fill_room;
              want_hit_event = 1'b0;
              want_use       = 1'b0;
            end
          end else begin
            want_cmd             = 1'b1;
            want_cmd_fields.dop  = DOP_RESPOND;
            want_cmd_fields.resp = RESP_SLVERR;
          end
        end else if (is_demand || is_prefetch || is_probe) begin
          if (!mshr_available || !fill_room || !way_available
              || (victim_entry.state == MESI_M && !victim_available && !reuse_origin)
              || (!is_demand && !pf_room)) begin
            // a way barred only by array work, or a free victim entry that s6 may take,
            // frees without a release, so the op replays at once
            if (is_demand) begin
              want_kill = 1'b1;
              want_resource.mshr = !mshr_available;
              want_resource.fill = !fill_room;
              want_resource.way = !way_available && !s3_victim_busy;
              want_resource.victim = victim_entry.state == MESI_M && !victim_available
                                     && !reuse_origin && !victim_free;
            end else begin
              // a prefetch or probe finding no mshr beyond the reserve is dropped, and a
              // probe answers so
              want_pf_drop         = 1'b1;
              want_cmd             = 1'b1;
              want_cmd_fields.dop  = DOP_RESPOND;
              want_cmd_fields.resp = RESP_DECERR;
            end
          end else begin
            want_miss_event = is_demand && !reentry;
            want_fill = 1'b1;
            want_fill_way = victim_way;
            want_mshr = 1'b1;
            want_mshr_op = s3_op.req.op inside {REQ_STORE, REQ_AMO} ? DREQ_RD_OWN : DREQ_RD_SHARED;
            want_join = 1'b1;
            want_join_owner.victim = 1'b0;
            want_join_owner.index = fill_target;
            want_plru = 1'b1;
            if (victim_entry.state != MESI_I) begin
              want_tag       = 1'b1;
              want_tag_way   = victim_way;
              want_tag_entry = '0;
            end
            if (victim_entry.state == MESI_M) begin
              want_victim                  = 1'b1;
              want_cmd                     = 1'b1;
              want_cmd_fields.dop          = DOP_VICTIM;
              want_cmd_fields.array_read   = 1'b1;
              want_cmd_fields.way          = WAY_IDX_W'(victim_way);
              want_cmd_fields.poison       = victim_entry.poison;
              want_cmd_fields.victim_index = victim_alloc_index;
              want_reuse                   = !victim_available;
            end
          end
        end else begin
          want_cmd             = 1'b1;
          want_cmd_fields.dop  = DOP_RESPOND;
          want_cmd_fields.resp = RESP_SLVERR;
        end
      end

      OP_SNOOP: begin
        want_cmd                     = 1'b1;
        want_cmd_fields.dop          = DOP_SNOOP;
        want_cmd_fields.snoop_answer = SRSP_I;
        if (s3_entry_stale) begin
          want_cmd         = 1'b0;
          want_snoop_retry = 1'b1;
        end else if (DEVICE_MEM
                     && ((fill_snoop_found && fill_device_bias[fill_snoop_index[FILL_W-1:0]])
                         || (victim_found && victim_device_bias[victim_found_index])
                         || (hit && !s3_error && hit_entry.owner == OWNER_DEVICE))) begin
          // the host holds no copy of a device-bias line, wherever the device keeps it
          want_protocol_error = 1'b1;
        end else if (held) begin
          want_cmd        = 1'b0;
          want_park       = 1'b1;
          want_park_index = held_fill;
        end else if (fill_snoop_found) begin
          if (fill_granted[fill_snoop_index[FILL_W-1:0]]) begin
            want_cmd        = 1'b0;
            want_park       = 1'b1;
            want_park_index = fill_snoop_index;
          end else if (fill_upgrade[fill_snoop_index[FILL_W-1:0]]
                     && !fill_copy_lost[fill_snoop_index[FILL_W-1:0]]) begin
            if (s3_op.snp.op == SNP_INV) want_lost = 1'b1;
            else want_cmd_fields.snoop_answer = SRSP_S;
          end
        end else if (s3_error) begin
          // the victim answer also reads the line's way, which the error may hide
          want_cmd         = 1'b0;
          want_snoop_retry = 1'b1;
        end else if (victim_found && !victim_snooped[victim_found_index]) begin
          // a dirty victim gives its data up to either snoop; only a line the cache still
          // holds (after a clean) stays shared. the home holds the data after either answer,
          // so later snoops are answered from the cache state below, without data
          want_cmd_fields.snoop_data        = 1'b1;
          want_cmd_fields.snoop_from_victim = 1'b1;
          want_cmd_fields.victim_index      = victim_found_index;
          want_victim_snooped               = 1'b1;
          if (s3_op.snp.op == SNP_SHARED && hit) begin
            want_cmd_fields.snoop_answer = SRSP_S_FWD_M;
            want_tag                     = 1'b1;
            want_tag_way                 = hit_way;
            want_tag_entry               = hit_entry;
            want_tag_entry.state         = MESI_S;
          end else begin
            want_cmd_fields.snoop_answer = SRSP_I_FWD_M;
            if (hit) begin
              want_tag       = 1'b1;
              want_tag_way   = hit_way;
              want_tag_entry = '0;
            end
          end
        end else if (hit) begin
          if (hit_entry.state == MESI_M) begin
            want_cmd_fields.snoop_data = 1'b1;
            want_cmd_fields.array_read = 1'b1;
            want_tag                   = 1'b1;
            want_tag_way               = hit_way;
            want_tag_entry             = hit_entry;
            if (s3_op.snp.op == SNP_INV) begin
              want_cmd_fields.snoop_answer = SRSP_I_FWD_M;
              want_tag_entry               = '0;
            end else begin
              want_cmd_fields.snoop_answer = SRSP_S_FWD_M;
              want_tag_entry.state         = MESI_S;
            end
          end else begin
            if (s3_op.snp.op == SNP_INV) begin
              want_tag       = 1'b1;
              want_tag_way   = hit_way;
              want_tag_entry = '0;
            end else begin
              want_cmd_fields.snoop_answer = SRSP_S;
              if (hit_entry.state == MESI_E) begin
                want_tag             = 1'b1;
                want_tag_way         = hit_way;
                want_tag_entry       = hit_entry;
                want_tag_entry.state = MESI_S;
              end
            end
          end
        end
      end

      OP_SCRUB: begin
        if (!s3_error && !owner_changed && !owner_found && hit && hit_way == s3_op.scrub_way[WAY_W-1:0]) begin
          want_cmd                   = 1'b1;
          want_cmd_fields.dop        = DOP_SCRUB;
          want_cmd_fields.array_read = 1'b1;
          want_rmw_slot              = 1'b1;
        end
      end

      // a set/way op reads the way and goes back as an op on the line found there
      OP_SETWAY: begin
        if (s3_error) begin
          want_setway_retry = 1'b1;
        end else if (setway_entry.state == MESI_I) begin
          want_cmd               = 1'b1;
          want_cmd_fields.dop    = DOP_NONE;
          want_cmd_fields.poison = 1'b0;
        end else begin
          want_setway_found = 1'b1;
        end
      end

      default: ;
    endcase

    // the first demand use of a prefetched line clears its flag
    if (want_use) begin
      if (!want_tag) begin
        want_tag       = 1'b1;
        want_tag_way   = hit_way;
        want_tag_entry = hit_entry;
      end
      want_tag_entry.prefetched = 1'b0;
    end

    want_cmd_fields.prefetched = hit && hit_entry.prefetched && !want_use;
    want_cmd_fields.pf_src     = hit_entry.pf_src;
    want_cmd_fields.pf_stream  = hit_entry.pf_stream;
  end

  // hold s3 for same-line work ahead, a forced array write, another tag writer or its own
  // pending tag write. an install holds only an op that writes a tag, a snoop or a line
  // operation, since a snoop or line operation would act on the fill entry in the cycle it
  // settles
  assign install_hold = install_fire && (want_tag || s3_op.kind != OP_PORT || line_op);
  assign stall = s3_valid && (line_busy || force_slot || install_hold || s6_tag_write
                              || payload_hold || write_pending
                              || (want_rmw_slot && !rmw_room)
                              || (want_fill_upgrade && upgrade_busy));

  logic act;
  assign act = s3_valid && !stall;

  assign kill = act && want_kill && s3_op.kind == OP_PORT;
  assign kill_resource = kill ? want_resource : '0;
  assign snoop_retry_valid = act && want_snoop_retry;

  assign cmd_valid = act && want_cmd;
  assign cmd = want_cmd_fields;

  // an op that read a tag error writes only the repair, which stands while its lowest way does
  assign repair_ways = s3_repair_ways & {WAYS{s3_error_repair}};

  always_comb begin
    if (s3_error) begin
      tag_write_ways    = repair_ways;
      tag_write_entries = s3_repair_entries;
    end else begin
      tag_write_ways = WAYS'(1) << want_tag_way;
      for (int unsigned w = 0; w < WAYS; w++) tag_write_entries[w] = want_tag_entry;
    end
  end

  assign tag_write_valid = act && want_tag && (!s3_error || s3_error_repair);

  assign plru_write_valid = act && want_plru;
  assign plru_write_bits = touched_bits;

  assign fill_alloc_valid = act && want_fill;
  assign fill_alloc_index = fill_target;
  assign fill_reuse_valid = act && want_fill && fill_reuse;
  assign fill_alloc_way = want_fill_way;
  assign fill_alloc_upgrade = want_fill_upgrade;
  assign mshr_alloc_valid = act && want_mshr;
  assign mshr_alloc_op = want_mshr_op;
  assign victim_alloc_valid = act && want_victim;
  assign victim_alloc_line = line_op ? line : evicted_line;
  assign victim_alloc_clean = want_victim_clean;
  assign victim_alloc_op = line_op;
  assign victim_alloc_device_bias = DEVICE_MEM && (line_op ? hit_entry.owner == OWNER_DEVICE
                                                           : victim_entry.owner == OWNER_DEVICE);
  assign victim_alloc_source = op_src_e'(s3_op.req.port[1:0]);

  assign setway_found = act && s3_op.kind == OP_SETWAY && want_setway_found;
  assign setway_line = line_of(setway_entry.tag[TAG_W-1:0], set);
  assign setway_retry = act && s3_op.kind == OP_SETWAY && want_setway_retry;
  assign setway_finish = act && s3_op.kind == OP_SETWAY;

  // waiters released by an acknowledged victim entry need a victim entry of their own when
  // their miss evicts a dirty line; with every entry held by such lists nothing would move,
  // so the head of the list takes the entry it drains from, and the rest of that list moves
  // behind it to the new fill entry of the same line
  assign reuse_origin = s3_op.source == SRC_REENTRY && s3_op.origin.victim;

  // likewise, with every fill entry settled and each list headed by a waiter that needs a new
  // one, the head takes the entry it drains from and goes back to the front of that list
  assign fill_reuse = s3_op.source == SRC_REENTRY && !s3_op.origin.victim && !fill_available;
  assign fill_room = fill_available || fill_reuse;
  assign fill_target = fill_reuse ? s3_op.origin.index : fill_index;
  assign victim_reuse_valid = act && want_victim && want_reuse;
  assign victim_alloc_index = (reuse_origin && !victim_available)
                              ? VICTIM_IDX_W'(s3_op.origin.index) : victim_index;
  // a line operation joins no list, so the rest of the list stays with the entry, which now
  // holds the operation's own writeback of the same line
  assign splice_valid = victim_reuse_valid && !line_op;
  assign splice_owner = (FILL_IDX_W + 1)'(FILLS) + (FILL_IDX_W + 1)'(s3_op.origin.index);

  // a flip's operation goes ahead of the waiters of the owner it waits for. when the owner
  // settles it re-enters first and passes them, because they may wait for an mshr that only
  // the end of the flip frees
  assign append_valid = act && want_join && !fill_reuse_valid && !flip_op;
  assign front_join_valid = act && want_join && flip_op;
  assign append_owner = want_join_owner.victim
                        ? (FILL_IDX_W + 1)'(FILLS) + (FILL_IDX_W + 1)'(want_join_owner.index)
                        : (FILL_IDX_W + 1)'(want_join_owner.index);
  assign append_index = s3_op.wait_index;

  assign park_valid = act && want_park;
  assign park_index = want_park_index;
  assign lost_valid = act && want_lost;
  assign lost_index = fill_snoop_index;
  assign victim_snooped_valid = act && want_victim_snooped;
  assign victim_snooped_index = victim_found_index;

  assign event_hit = act && want_hit_event;
  assign event_miss = act && want_miss_event;

  // prefetch outcomes and training events
  assign pf_issue = act && want_mshr && s3_op.kind == OP_PORT && !is_demand;
  assign pf_drop = act && want_pf_drop;
  assign event_demand_miss = act && want_mshr && s3_op.kind == OP_PORT && is_demand;
  assign event_merge = act && want_join && owner_found && s3_op.kind == OP_PORT && is_demand
                       && !owner.victim && fill_pf_open[owner.index[FILL_W-1:0]];
  assign event_merge_fill = FILLS'(1) << owner.index[FILL_W-1:0];
  assign event_use = act && want_use;

  // a prefetched line invalidated before any use, by eviction or by a snoop
  assign event_unused = act && !s3_error && !want_use && want_tag && want_tag_entry.state == MESI_I
                        && s3_entries[want_tag_way].state != MESI_I
                        && s3_entries[want_tag_way].prefetched;
  assign event_entry = want_use ? hit_entry : s3_entries[want_tag_way];
  assign event_line = line_of(event_entry.tag[TAG_W-1:0], set);

  // ways repaired beyond the reported one, by kind
  always_comb begin
    repaired_ce = '0;
    repaired_ue = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (repair_ways[w] && !s3_error_ue_ways[w]) repaired_ce = repaired_ce + 1'b1;
      if (repair_ways[w] && s3_error_ue_ways[w]) repaired_ue = repaired_ue + 1'b1;
    end
    if (s3_error_uncorrectable) repaired_ue = repaired_ue - 1'b1;
    else repaired_ce = repaired_ce - 1'b1;
  end

  // tag error and protocol error reports
  always_comb begin
    err_valid = 1'b0;
    err       = '0;
    err.bank  = BANK_IDX_W'(BANK_INDEX);
    err.set   = SET_IDX_W'(set);
    err.line  = line;
    if (act && s3_error_repair) begin
      err_valid    = 1'b1;
      err.kind     = s3_error_uncorrectable ? ERR_TAG_UE : ERR_TAG_CE;
      err.way      = WAY_IDX_W'(s3_error_way);
      err.syndrome = s3_error_syndrome;
      err.more_ce  = repaired_ce;
      err.more_ue  = repaired_ue;
      if (!s3_error_uncorrectable) err.line = line_of(s3_error_entry.tag[TAG_W-1:0], set);
    end else if (act && want_protocol_error) begin
      err_valid = 1'b1;
      err.kind  = ERR_PROTOCOL;
      err.way   = WAY_IDX_W'(hit_way);
    end
  end

endmodule
