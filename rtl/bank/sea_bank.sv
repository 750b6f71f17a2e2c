module sea_bank
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0,
    parameter int unsigned CAPACITY   = 512 * 1024,
    parameter int unsigned WAYS       = 8,
    parameter int unsigned BANKS      = 4,
    parameter int unsigned MSHRS      = 96,
    parameter bit          DEVICE_MEM = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
          sea_req_if.dst          req,
          sea_rsp_if.src          rsp,
          sea_lreq_if.bank        lreq,
          sea_lrsp_if.bank        lrsp,
          sea_snp_if.bank         snp,
          sea_ldata_if.bank       snp_data,
          sea_ldata_if.bank       wb_data,
          sea_bank_ctrl_if.bank   ctrl,
          sea_bank_op_if.bank     op,
          sea_devmem_bank_if.bank devmem,
          sea_bias_bank_if.bank   bias,

    // prefetch units
    input sea_pf_pkg::pf_ctrl_t pf_fields,
          sea_pf_req_if.dst     stride_pf,
          sea_pf_req_if.dst     walker_pf,
          sea_pf_probe_if.dst   probe,
          sea_pf_answer_if.src  answer,
          sea_train_if.bank     train
);

  localparam int unsigned SETS = CAPACITY / LINE_BYTES / WAYS / BANKS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_W - BANK_W;
  localparam int unsigned MSHRS_PER_BANK = MSHRS / BANKS;
  localparam int unsigned FILLS = MSHRS_PER_BANK + FILL_EXTRA;
  localparam int unsigned WAITS = MSHRS_PER_BANK + WAIT_EXTRA;
  localparam int unsigned OWNERS = FILLS + VICTIMS_PER_BANK;
  localparam int unsigned WQ_COUNT_W = $clog2(WRITE_QUEUE_DEPTH + 1);
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_FIFO_DEPTH + 1);
  localparam int unsigned SNP_COUNT_W = $clog2(SNPRSP_FIFO_DEPTH + 1);

  // sweep
  logic                                                        sweep_write;
  logic         [                  SET_W-1:0]                  sweep_set;
  logic                                                        sweep_done;
  logic         [              SET_IDX_W-1:0]                  sweep_count;

  // s0
  logic                                                        s0_valid;
  pipe_op_t                                                    s0_op;
  logic                                                        s1_free;
  logic                                                        held_valid;
  logic                                                        ring_picked;
  logic         [             WAIT_IDX_W-1:0]                  issue_index;
  pipe_op_t                                                    held_op;
  logic                                                        held_port;
  logic                                                        held_snoop;
  logic                                                        port_room;
  logic                                                        snoop_room;
  logic                                                        retry_take;
  logic                                                        release_take;
  logic                                                        snoop_take;
  logic                                                        ring_take;
  logic                                                        reentry_take;
  logic                                                        scrub_take;
  logic                                                        port_take;
  logic                                                        port_accept;
  logic                                                        arrival_room;
  logic                                                        arrival_valid;
  logic         [             WAIT_IDX_W-1:0]                  arrival_index;
  pipe_req_t                                                   arrival_req;
  logic                                                        snoop_in_valid;
  h2d_snp_t                                                    snoop_in;
  logic                                                        s3_payload;
  logic                                                        payload_hold;
  logic                                                        payload_waited_q;
  logic                                                        read_pipe;
  wait_data_t                                                  wait_data;
  wait_header_t                                                s2_header;
  logic                                                        peek_a_req_valid;
  logic                                                        peek_a_data_valid;

  // lookup
  logic                                                        s1_valid;
  pipe_op_t                                                    s1_op;
  logic                                                        s2_valid;
  pipe_op_t                                                    s2_op;
  logic                                                        s3_valid;
  pipe_op_t                                                    s3_op;
  tag_entry_t   [                   WAYS-1:0]                  s3_entries;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  logic         [                   WAYS-1:0]                  s3_hits;
  // verilator lint_on UNUSEDSIGNAL
  logic         [                   WAYS-2:0]                  s3_plru;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  logic         [                   WAYS-1:0]                  s3_reserved;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                        s3_hit;
  logic         [                  WAY_W-1:0]                  s3_hit_way;
  tag_entry_t                                                  s3_hit_entry;
  logic                                                        s3_victim_valid;
  logic         [                  WAY_W-1:0]                  s3_victim_way;
  logic                                                        s3_victim_busy;
  tag_entry_t                                                  s3_victim_entry;
  logic                                                        s3_owner_found;
  owner_t                                                      s3_owner;
  logic                                                        s3_fill_snoop_found;
  logic         [             FILL_IDX_W-1:0]                  s3_fill_snoop_index;
  logic                                                        s3_victim_snoop_found;
  logic         [           VICTIM_IDX_W-1:0]                  s3_victim_snoop_index;
  logic         [                  FILLS-1:0]                  s3_fill_seen;
  logic         [                  FILLS-1:0]                  s3_fill_seen_draining;
  logic         [                  FILLS-1:0]                  s3_fill_seen_settled;
  logic         [       VICTIMS_PER_BANK-1:0]                  s3_victim_seen;
  logic         [       VICTIMS_PER_BANK-1:0]                  s3_victim_seen_draining;
  logic         [       VICTIMS_PER_BANK-1:0]                  s3_victim_seen_acked;
  logic                                                        s3_owner_stale;
  logic                                                        s3_entry_stale;
  logic         [                  FILLS-1:0]                  fill_device_owner;
  logic         [                  FILLS-1:0]                  fill_device_bias;
  logic         [       VICTIMS_PER_BANK-1:0]                  victim_device_bias;
  logic                                                        victim_alloc_device_bias;
  logic                                                        s3_error;
  logic                                                        s3_error_repair;
  logic         [                   WAYS-1:0]                  s3_repair_ways;
  tag_entry_t   [                   WAYS-1:0]                  s3_repair_entries;
  logic         [                   WAYS-1:0]                  s3_error_ue_ways;
  logic                                                        s3_held_line;
  logic                                                        s3_error_uncorrectable;
  logic         [                  WAY_W-1:0]                  s3_error_way;
  tag_entry_t                                                  s3_error_entry;
  logic         [                        7:0]                  s3_error_syndrome;

  // confirm and decide
  logic                                                        owner_changed;
  logic                                                        fill_snoop_found;
  logic                                                        victim_found;
  logic                                                        snoop_held;
  logic         [             FILL_IDX_W-1:0]                  snoop_held_fill;
  logic                                                        order_blocked;
  logic                                                        flip_passes;
  logic                                                        rmw_room;
  logic                                                        upgrade_busy;
  logic                                                        s3_stall;
  logic                                                        s3_kill;
  resource_t                                                   kill_resource;
  logic                                                        s3_victim_room;
  logic                                                        s3_victim_free;
  logic                                                        cmd_valid;
  data_cmd_t                                                   cmd;
  logic                                                        s3_tag_write;
  logic         [                   WAYS-1:0]                  s3_tag_ways;
  tag_entry_t   [                   WAYS-1:0]                  s3_tag_entries;
  logic                                                        tag_write_s3;
  logic                                                        s3_write_q;
  logic                                                        s3_write_overtaken;
  logic         [                  SET_W-1:0]                  s3_write_set_q;
  logic         [                   WAYS-1:0]                  s3_write_ways_q;
  tag_entry_t   [                   WAYS-1:0]                  s3_write_entries_q;
  logic                                                        s3_write_pending;
  logic                                                        s3_write_line;
  logic                                                        plru_write_q;
  logic         [                  SET_W-1:0]                  plru_write_set_q;
  logic         [                   WAYS-2:0]                  plru_write_bits_q;
  logic                                                        tag_write_install;
  logic                                                        plru_write;
  logic         [                   WAYS-2:0]                  plru_bits;
  logic                                                        fill_alloc;
  logic         [             FILL_IDX_W-1:0]                  fill_alloc_index;
  logic                                                        fill_reuse;
  logic         [                  WAY_W-1:0]                  fill_alloc_way;
  logic                                                        fill_alloc_upgrade;
  logic                                                        mshr_alloc;
  d2h_req_op_e                                                 mshr_alloc_op;
  logic                                                        victim_alloc_s3;
  logic                                                        victim_reuse;
  logic         [           VICTIM_IDX_W-1:0]                  victim_alloc_s3_index;
  logic                                                        splice_valid;
  logic         [               FILL_IDX_W:0]                  splice_owner;
  logic         [            LINE_ADDR_W-1:0]                  victim_alloc_s3_line;
  logic                                                        append_valid;
  logic         [               FILL_IDX_W:0]                  append_owner;
  logic         [             WAIT_IDX_W-1:0]                  append_index;
  logic                                                        front_join_valid;
  logic                                                        s2_flip_op;
  logic         [                        1:0]                  kill_front_count;
  logic         [                        2:0][ WAIT_IDX_W-1:0] kill_front_items;
  logic         [                        1:0]                  kill_tail_count;
  logic         [                        2:0][ WAIT_IDX_W-1:0] kill_tail_items;
  logic                                                        owner_front_valid;
  logic         [               FILL_IDX_W:0]                  owner_front_owner;
  logic         [             WAIT_IDX_W-1:0]                  owner_front_index;
  logic                                                        reentry_done;
  logic                                                        park_valid;
  logic         [             FILL_IDX_W-1:0]                  park_index;
  logic                                                        lost_valid;
  logic         [             FILL_IDX_W-1:0]                  lost_index;
  logic                                                        victim_snooped_valid;
  logic         [           VICTIM_IDX_W-1:0]                  victim_snooped_index;
  logic                                                        snoop_retry_push;
  logic                                                        event_hit;
  logic                                                        event_miss;
  logic                                                        s3_err_valid;
  err_report_t                                                 s3_err;
  logic                                                        s3_err_valid_q;
  err_report_t                                                 s3_err_q;

  // prefetch
  logic                                                        pf_room;
  logic         [                  FILLS-1:0]                  fill_pf_open;
  logic                                                        pf_issue;
  logic                                                        pf_drop;
  logic                                                        event_demand_miss;
  logic                                                        event_merge;
  logic         [                  FILLS-1:0]                  event_merge_fill;
  logic                                                        event_use;
  logic                                                        event_unused;
  tag_entry_t                                                  event_entry;
  logic         [            LINE_ADDR_W-1:0]                  event_line;
  logic         [                  FILLS-1:0]                  fill_prefetch;
  logic         [                  FILLS-1:0]                  fill_pf_src;
  logic         [                  FILLS-1:0][STREAM_ID_W-1:0] fill_pf_stream;

  logic                                                        pf_intake;
  bank_req_t                                                   pf_intake_req;
  logic                                                        wait_entry_valid;
  bank_req_t                                                   wait_entry_req;
  logic         [        $clog2(WAITS+1)-1:0]                  wait_free;

  // data stages
  logic         [                        2:0]                  stage_valid;
  data_cmd_t    [                        2:0]                  stage_cmd;
  logic         [      WRITE_QUEUE_DEPTH-1:0]                  queue_valid;
  array_write_t [      WRITE_QUEUE_DEPTH-1:0]                  queue_entry;
  logic         [             WQ_COUNT_W-1:0]                  queue_count;
  logic                                                        force_slot;
  logic                                                        install_fire;
  logic                                                        s6_rsp_valid;
  rsp_head_t                                                   s6_rsp;
  logic         [                 LINE_W-1:0]                  s6_rsp_data;
  logic                                                        s6_snoop_valid;
  snoop_head_t                                                 s6_snoop;
  logic         [                 LINE_W-1:0]                  s6_snoop_data;
  logic                                                        victim_read;
  logic         [           VICTIM_IDX_W-1:0]                  victim_read_index;
  logic         [                 LINE_W-1:0]                  victim_read_data;
  logic                                                        s6_err_valid;
  err_report_t                                                 s6_err;
  logic                                                        s6_tag_write;
  logic         [                  SET_W-1:0]                  s6_tag_set;
  logic         [                  WAY_W-1:0]                  s6_tag_way;
  logic                                                        s6_unused;
  tag_entry_t                                                  s6_unused_entry;
  logic         [            LINE_ADDR_W-1:0]                  s6_unused_line;
  logic                                                        s6_free;
  logic         [             WAIT_IDX_W-1:0]                  s6_free_index;
  logic                                                        s6_replay;
  logic         [             WAIT_IDX_W-1:0]                  s6_replay_index;
  logic                                                        s6_scrub;
  scrub_t                                                      s6_scrub_entry;
  logic                                                        fill_copy;
  logic         [             FILL_IDX_W-1:0]                  fill_copy_index;
  logic         [                 LINE_W-1:0]                  copy_data;
  logic                                                        copy_poison;
  logic                                                        victim_data;
  logic         [           VICTIM_IDX_W-1:0]                  victim_data_index;
  logic                                                        victim_alloc_s6;
  logic         [            LINE_ADDR_W-1:0]                  victim_alloc_s6_line;

  // tag write port
  logic                                                        tag_write;
  logic         [                  SET_W-1:0]                  tag_write_set;
  logic         [                   WAYS-1:0]                  tag_write_ways;
  tag_entry_t   [                   WAYS-1:0]                  tag_write_entries;
  logic                                                        plru_port_write;
  logic         [                  SET_W-1:0]                  plru_port_set;
  logic         [                   WAYS-2:0]                  plru_port_bits;

  // wait buffer
  logic                                                        wait_available;
  logic                                                        port_wait_room;
  logic         [             WAIT_IDX_W-1:0]                  wait_index;
  logic         [               FILL_IDX_W:0]                  peek_a_owner;
  logic                                                        peek_a_valid;
  logic                                                        peek_a_last;
  logic         [             WAIT_IDX_W-1:0]                  peek_a_index;
  pipe_req_t                                                   peek_a_req;
  logic                                                        pop_a;
  logic         [               FILL_IDX_W:0]                  peek_b_owner;
  logic                                                        peek_b_valid;
  logic         [             WAIT_IDX_W-1:0]                  peek_b_index;
  logic         [                 OWNERS-1:0]                  owner_nonempty;
  logic         [                 OWNERS-1:0]                  owner_busy;
  logic         [                 OWNERS-1:0]                  owner_pinned;
  logic         [                  FILLS-1:0]                  s2_fill_pin;
  logic         [       VICTIMS_PER_BANK-1:0]                  s2_victim_pin;
  logic         [                        2:0]                  ring_front_count;
  logic         [                        4:0][ WAIT_IDX_W-1:0] ring_front_items;
  logic         [                        2:0]                  ring_tail_count;
  logic         [                        3:0][ WAIT_IDX_W-1:0] ring_tail_items;

  // s3 list updates, applied a cycle later
  logic                                                        kill_q;
  logic                                                        squash;
  logic                                                        append_valid_q;
  logic         [               FILL_IDX_W:0]                  append_owner_q;
  logic         [             WAIT_IDX_W-1:0]                  append_index_q;
  logic                                                        splice_valid_q;
  logic         [               FILL_IDX_W:0]                  splice_owner_q;
  logic                                                        list_front_valid;
  logic         [               FILL_IDX_W:0]                  list_front_owner;
  logic         [             WAIT_IDX_W-1:0]                  list_front_index;
  logic                                                        list_reentry_done;
  logic                                                        ring_valid;
  logic         [             WAIT_IDX_W-1:0]                  ring_index;
  pipe_req_t                                                   ring_req;
  logic                                                        ring_retried;
  logic                                                        ring_match;
  logic                                                        s2_ring_match;
  logic                                                        s3_load;
  logic                                                        s3_line_busy;
  logic         [            LINE_ADDR_W-1:0]                  s6_replay_line;
  logic                                                        fill_free;
  logic         [             WAIT_IDX_W-1:0]                  fill_free_index;

  // fill buffer
  logic                                                        fill_available;
  logic         [             FILL_IDX_W-1:0]                  fill_index;
  logic                                                        release_valid;
  h2d_snp_t                                                    release_snoop;
  logic                                                        fill_busy;
  logic                                                        fill_rsp_valid;
  rsp_head_t                                                   fill_rsp;
  logic         [                 LINE_W-1:0]                  fill_rsp_data;
  logic                                                        fill_rsp_ready;
  logic                                                        fill_rsp_waiting;
  logic                                                        fill_snoop_valid;
  snoop_head_t                                                 fill_snoop;
  logic         [                 LINE_W-1:0]                  fill_snoop_data;
  logic                                                        fill_snoop_ready;
  logic                                                        fill_snoop_waiting;
  logic                                                        fill_err_valid;
  err_report_t                                                 fill_err;
  logic                                                        install_valid;
  logic         [             FILL_IDX_W-1:0]                  install_index;
  logic         [                  SET_W-1:0]                  install_set;
  logic         [                  WAY_W-1:0]                  install_way;
  tag_entry_t                                                  install_entry;
  logic         [                 LINE_W-1:0]                  install_data;
  logic                                                        fill_drain_start;
  logic         [                  FILLS-1:0]                  fill_arrival;
  logic         [                  FILLS-1:0]                  fill_valid;
  logic         [                  FILLS-1:0][LINE_ADDR_W-1:0] fill_line;
  logic         [                  FILLS-1:0][      WAY_W-1:0] fill_way;
  logic         [                  FILLS-1:0]                  fill_granted;
  logic         [                  FILLS-1:0]                  fill_draining;
  logic         [                  FILLS-1:0]                  fill_upgrade;
  logic         [                  FILLS-1:0]                  fill_local_ready;
  logic         [                  FILLS-1:0]                  fill_copy_lost;
  logic         [                  FILLS-1:0]                  fill_settled;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  logic         [                  FILLS-1:0]                  fill_parked;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                        fill_released;
  logic                                                        fill_copy_busy;
  logic                                                        s6_pf_op;
  logic                                                        fill_pf_op;
  logic         [               FILL_IDX_W:0]                  fill_next_owner;
  logic         [               FILL_IDX_W:0]                  fill_pick_owner;

  // victim buffer
  logic                                                        victim_s6_available;
  logic         [           VICTIM_IDX_W-1:0]                  victim_s6_index;
  logic                                                        victim_s3_available;
  logic                                                        victim_s3_room;
  logic                                                        victim_free;
  logic         [       VICTIMS_PER_BANK-1:0]                  victim_closed;
  logic                                                        victim_spare_two;
  logic                                                        victim_s3_closes;
  logic                                                        victim_s6_closes;
  logic                                                        s3_may_close;
  logic                                                        owner_closed;
  logic         [                  FILLS-1:0]                  fill_retried;
  logic         [           VICTIM_IDX_W-1:0]                  victim_s3_index;
  logic                                                        victim_send_valid;
  logic         [           VICTIM_IDX_W-1:0]                  victim_send_index;
  logic         [            LINE_ADDR_W-1:0]                  victim_send_line;
  logic                                                        victim_send_taken;
  logic                                                        victim_ack;
  logic         [           VICTIM_IDX_W-1:0]                  victim_ack_index;
  logic         [       VICTIMS_PER_BANK-1:0]                  victim_valid;
  logic         [       VICTIMS_PER_BANK-1:0][LINE_ADDR_W-1:0] victim_line;
  logic         [       VICTIMS_PER_BANK-1:0]                  victim_draining;
  logic         [       VICTIMS_PER_BANK-1:0]                  victim_snooped;
  logic         [       VICTIMS_PER_BANK-1:0]                  victim_acked;
  logic         [       VICTIMS_PER_BANK-1:0]                  victim_unacked;
  logic                                                        stray_rsp;
  logic                                                        stray_data;
  logic         [       VICTIMS_PER_BANK-1:0]                  victim_entry_poison;
  logic                                                        victim_released;

  // mshr slice
  logic                                                        mshr_available;
  logic         [         MSHRS_PER_BANK-1:0]                  mshr_valid;
  logic         [         MSHRS_PER_BANK-1:0][ MSHR_GEN_W-1:0] mshr_gen;
  logic         [         MSHRS_PER_BANK-1:0]                  mshr_sent;
  logic         [          MSHRS_PER_BANK-1:0]                  mshr_out;
  logic         [         MSHRS_PER_BANK-1:0]                  mshr_granted;
  logic         [         MSHRS_PER_BANK-1:0][ FILL_IDX_W-1:0] mshr_fill;
  logic                                                        grant_valid;
  logic         [             FILL_IDX_W-1:0]                  grant_fill;
  mesi_e                                                       grant_state;
  logic                                                        done_valid;
  logic         [                  FILLS-1:0]                  done_fills;
  logic                                                        beat_valid;
  logic         [             FILL_IDX_W-1:0]                  beat_fill;
  logic                                                        beat_index;
  logic         [                 BEAT_W-1:0]                  beat_data;
  logic                                                        beat_poison;
  logic                                                        retry_valid;
  logic         [             FILL_IDX_W-1:0]                  retry_fill;
  logic                                                        event_writeback;
  logic                                                        event_retry;

  // re-entry, replay gate, snoop retries, scrubs
  logic                                                        reentry_busy_q;
  owner_t                                                      reentry_origin_q;
  logic                                                        reentry_valid;
  owner_t                                                      reentry_origin;
  logic                                                        ring_blocked;
  logic         [                  WAITS-1:0]                  flip_entries;
  logic                                                        snoop_retry_valid;
  h2d_snp_t                                                    snoop_retry_head;
  logic                                                        scrub_valid;
  scrub_t                                                      scrub_head;

  // output queues
  logic         [            RSP_COUNT_W-1:0]                  rsp_count;
  logic         [            SNP_COUNT_W-1:0]                  snp_count;

  // line operations
  logic                                                        op_claim;
  logic                                                        op_claim_unless_full;
  logic                                                        op_block;
  logic                                                        op_alloc;
  req_op_e                                                     op_alloc_code;
  logic         [            LINE_ADDR_W-1:0]                  op_alloc_line;
  op_src_e                                                     op_alloc_source;
  logic                                                        wait_alloc;
  bank_req_t                                                   wait_alloc_req;
  logic                                                        line_op_valid;
  pipe_op_t                                                    line_op;
  logic                                                        line_op_take;
  logic                                                        victim_alloc_clean;
  logic                                                        victim_alloc_op;
  op_src_e                                                     victim_alloc_source;
  logic                                                        victim_send_clean;
  logic                                                        setway_found;
  logic         [            LINE_ADDR_W-1:0]                  setway_line;
  logic                                                        setway_retry;
  logic                                                        setway_finish;
  logic                                                        s6_op_done_valid;
  op_done_t                                                    s6_op_done;
  logic                                                        ack_op_done_valid;
  op_done_t                                                    ack_op_done;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  logic         [$clog2(OP_DONE_DEPTH+1)-1:0]                  op_done_count;
  // verilator lint_on UNUSEDSIGNAL

  // device memory and bias (d build)
  logic                                                        alloc_device;
  logic                                                        victim_s3_device;
  logic                                                        victim_s6_device;
  logic         [                  FILLS-1:0]                  fill_marked;
  logic         [                  FILLS-1:0]                  fill_held;
  logic         [                  FILLS-1:0]                  fill_home_sent;
  owner_e                                                      grant_owner;
  logic         [         MSHRS_PER_BANK-1:0]                  mshr_device;
  logic         [         MSHRS_PER_BANK-1:0]                  mshr_resend;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  logic         [       VICTIMS_PER_BANK-1:0]                  victim_device;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                        device_write_sent;

  // injection
  logic                                                        inject_tag;
  logic                                                        inject_data;
  logic                                                        tag_inject_applied;
  logic                                                        data_inject_applied;

  function automatic logic [$clog2(OWNERS)-1:0] owner_number(owner_t owner);
    return owner.victim ?
        ($clog2(OWNERS))'(FILLS) + ($clog2(OWNERS))'(owner.index) : ($clog2(OWNERS))'(owner.index);
  endfunction

  // device window lines and the fill entries whose page a flip holds
  function automatic logic in_device_window(window_t window, logic [PAGE_W-1:0] page);
    return page >= window.base && page < window.limit;
  endfunction

  assign alloc_device = DEVICE_MEM && in_device_window(
      bias.dev_window, s3_op.req.line[LINE_ADDR_W-1:LINE_ADDR_W-PAGE_W]
  );
  assign victim_s3_device = DEVICE_MEM && in_device_window(
      bias.dev_window, victim_alloc_s3_line[LINE_ADDR_W-1:LINE_ADDR_W-PAGE_W]
  );
  assign victim_s6_device = DEVICE_MEM && in_device_window(
      bias.dev_window, victim_alloc_s6_line[LINE_ADDR_W-1:LINE_ADDR_W-PAGE_W]
  );

  always_comb begin
    fill_marked = '0;
    for (int unsigned f = 0; f < FILLS; f++) begin
      for (int unsigned c = 0; c < sea_devmem_pkg::FLIP_CONTEXTS; c++) begin
        if (DEVICE_MEM && bias.mark_valid[c]
            && bias.mark_page[c] == fill_line[f][LINE_ADDR_W-1:LINE_ADDR_W-PAGE_W]) begin
          fill_marked[f] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    fill_held = '0;
    for (int unsigned m = 0; m < MSHRS_PER_BANK; m++) begin
      if (mshr_valid[m] && !mshr_sent[m] && !mshr_resend[m] && !mshr_granted[m]
          && fill_marked[mshr_fill[m][$clog2(
              FILLS
          )-1:0]]) begin
        fill_held[mshr_fill[m][$clog2(FILLS)-1:0]] = 1'b1;
      end
    end
  end

  // fill entries whose miss went to the home and waits for its grant, or goes again after a
  // retry
  always_comb begin
    fill_home_sent = '0;
    for (int unsigned m = 0; m < MSHRS_PER_BANK; m++) begin
      if (DEVICE_MEM && mshr_valid[m] && (mshr_sent[m] || mshr_resend[m]) && !mshr_granted[m]
          && !mshr_device[m]) begin
        fill_home_sent[mshr_fill[m][$clog2(FILLS)-1:0]] = 1'b1;
      end
    end
  end

  // d build: fill entries of device-bias lines, whose miss went to device memory or whose
  // grant came from it, and victim entries of device-bias lines, kept from their allocation
  always_comb begin
    fill_device_bias = fill_device_owner;
    for (int unsigned m = 0; m < MSHRS_PER_BANK; m++) begin
      if (DEVICE_MEM && mshr_valid[m] && (mshr_sent[m] || mshr_resend[m]) && mshr_device[m]) begin
        fill_device_bias[mshr_fill[m][$clog2(FILLS)-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_device_bias <= '0;
    end else begin
      if (victim_alloc_s6)
        victim_device_bias[victim_s6_index] <= DEVICE_MEM && stage_cmd[2].device_bias;
      if (victim_alloc_s3) victim_device_bias[victim_alloc_s3_index] <= victim_alloc_device_bias;
    end
  end

  // fill entries whose mshr took a retry after the grant-pending snoop naming it arrived. the
  // retry answered the request that snoop names, so the snoop is answered at once, even where
  // the mshr has sent its request again before the snoop reaches s3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_retried <= '0;
    end else begin
      for (int unsigned m = 0; m < MSHRS_PER_BANK; m++) begin
        if (snp.snp_valid && snp.snp_ready && snp.snp.grant_pending && !snp.snp.grant_tag.victim
            && 32'(snp.snp.grant_tag.index) == m) begin
          fill_retried[mshr_fill[m][$clog2(FILLS)-1:0]] <= 1'b0;
        end
      end
      if (retry_valid) fill_retried[retry_fill[$clog2(FILLS)-1:0]] <= 1'b1;
    end
  end

  // victim entry for s3: s6 takes a free entry first when a dirty read there finds an
  // uncorrectable error, which is known late, so s3 counts on an entry only where two are free
  // or s6 reads no dirty line
  always_comb begin
    logic [$clog2(VICTIMS_PER_BANK+1)-1:0] free;
    logic [$clog2(VICTIMS_PER_BANK+1)-1:0] spare;
    logic                                  s6_may_take;
    free  = '0;
    spare = '0;
    for (int unsigned v = 0; v < VICTIMS_PER_BANK; v++) begin
      free  = free + ($clog2(VICTIMS_PER_BANK + 1))'(!victim_valid[v]);
      spare = spare + ($clog2(VICTIMS_PER_BANK + 1))'(!victim_valid[v] || victim_closed[v]);
    end
    s6_may_take = stage_valid[2] && stage_cmd[2].dirty
                  && stage_cmd[2].dop inside {DOP_LOAD, DOP_RMW};
    victim_s3_room = free >= 2 || (free == 1 && !s6_may_take);
    victim_free = free != 0;
    victim_spare_two = spare >= 2;
    victim_s3_closes = spare <= 1;
    victim_s6_closes = spare <= 2;
  end

  // one victim entry is always free or closed. a request takes the last such entry only from
  // the head of a draining fill list, or as a flip's operation, whose page keeps its misses in
  // their mshrs until the flip ends. the entry is then closed: it takes no waiters, so it frees
  // at its writeback's acknowledgement whatever the wait lists do. s6 closes the entry it takes
  // while two or fewer are spare, since s3 may take one in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_closed <= '0;
    end else begin
      if (victim_alloc_s6) victim_closed[victim_s6_index] <= victim_s6_closes;
      if (victim_alloc_s3) begin
        victim_closed[victim_alloc_s3_index] <= !victim_reuse && victim_s3_closes;
      end
    end
  end

  assign s3_may_close = (s3_op.source == SRC_REENTRY && !s3_op.origin.victim)
                        || (DEVICE_MEM && s3_op.kind == OP_PORT
                            && flip_entries[s3_op.wait_index[$clog2(WAITS)-1:0]]);
  assign owner_closed = s3_owner.victim && victim_closed[s3_owner.index[VICTIM_IDX_W-1:0]];

  sea_bank_sweep #(
      .SETS(SETS)
  ) u_sweep (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(sweep_write),
      .write_set  (sweep_set),
      .done       (sweep_done),
      .swept      (sweep_count)
  );

  sea_bank_reentry #(
      .FILLS     (FILLS),
      .WAITS     (WAITS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_reentry (
      .clk                (clk),
      .rst_n              (rst_n),
      .fill_draining      (fill_draining),
      .victim_draining    (victim_draining),
      .owner_nonempty     (owner_nonempty),
      .peek_b_valid       (peek_b_valid),
      .peek_b_owner       (peek_b_owner),
      .reentry_valid      (reentry_valid),
      .reentry_origin     (reentry_origin),
      .reentry_take       (reentry_take),
      .list_reentry_done  (list_reentry_done),
      .reentry_busy       (reentry_busy_q),
      .reentry_busy_origin(reentry_origin_q),
      .kill_resource      (kill_resource),
      .s3_op              (s3_op),
      .done_valid         (done_valid),
      .fill_released      (fill_released),
      .fill_settled       (fill_settled),
      .victim_released    (victim_released),
      .ring_index         (ring_index),
      .ring_blocked       (ring_blocked),
      .wait_alloc         (wait_alloc),
      .wait_index         (wait_index),
      .op_alloc           (op_alloc),
      .op_alloc_source    (op_alloc_source),
      .flip_entries       (flip_entries)
  );

  // the ring and the draining lists share one read of the request headers; the pick selects
  // the entry
  assign issue_index = ring_picked ? ring_index : peek_b_index;

  sea_bank_arb u_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (sweep_done),
      .s1_free        (s1_free),
      .hold           (kill_q),
      .port_room      (port_room),
      .snoop_room     (snoop_room),
      .retry_valid    (snoop_retry_valid),
      .retry_snoop    (snoop_retry_head),
      .retry_take     (retry_take),
      .release_valid  (release_valid),
      .release_snoop  (release_snoop),
      .release_take   (release_take),
      .snoop_valid    (snoop_in_valid),
      .snoop          (snoop_in),
      .snoop_take     (snoop_take),
      .ring_valid     (ring_valid),
      .ring_blocked   (ring_blocked),
      .ring_index     (ring_index),
      .ring_req       (ring_req),
      .ring_retried   (ring_retried),
      .ring_take      (ring_take),
      .reentry_valid  (reentry_valid),
      .reentry_origin (reentry_origin),
      .reentry_index  (peek_b_index),
      .reentry_req    (ring_req),
      .reentry_retried(ring_retried),
      .reentry_take   (reentry_take),
      .scrub_valid    (scrub_valid),
      .scrub          (scrub_head),
      .scrub_take     (scrub_take),
      .port_valid     (arrival_valid),
      .port_req       (arrival_req),
      .port_index     (arrival_index),
      .port_take      (port_take),
      .line_op_valid  (line_op_valid),
      .line_op        (line_op),
      .line_op_take   (line_op_take),
      .s0_valid       (s0_valid),
      .s0_op          (s0_op),
      .ring_picked    (ring_picked),
      .held_valid     (held_valid),
      .held_op        (held_op),
      .held_port      (held_port),
      .held_snoop     (held_snoop)
  );

  // requests and snoops are taken into queues whose room is known at the start of the
  // cycle, so neither ready depends on the pipeline's stall or kill
  assign req.ready = sweep_done && port_wait_room && arrival_room && !op_claim && !op_block;
  assign port_accept = req.valid && req.ready;

  sea_bank_ops #(
      .BANK_INDEX(BANK_INDEX),
      .BANKS     (BANKS),
      .SETS      (SETS),
      .DEVICE_MEM(DEVICE_MEM),
      .WAITS     (WAITS)
  ) u_ops (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (sweep_done),
      .op               (op),
      .wait_available   (wait_available),
      .wait_free     (wait_free),
      .wait_index       (wait_index),
      .port_valid       (req.valid),
      .port_queued      (arrival_valid),
      .claim            (op_claim),
      .claim_unless_full(op_claim_unless_full),
      .port_room     (port_wait_room),
      .port_block       (op_block),
      .alloc_valid      (op_alloc),
      .alloc_op         (op_alloc_code),
      .alloc_line       (op_alloc_line),
      .alloc_source     (op_alloc_source),
      .s0_valid         (line_op_valid),
      .s0_op            (line_op),
      .s0_take          (line_op_take),
      .setway_found     (setway_found),
      .setway_line      (setway_line),
      .setway_retry     (setway_retry),
      .setway_finish    (setway_finish),
      .s6_done_valid    (s6_op_done_valid),
      .s6_done          (s6_op_done),
      .ack_done_valid   (ack_op_done_valid),
      .ack_done         (ack_op_done),
      .done_count       (op_done_count)
  );

  // an operation's wait entry holds its opcode, its line and its source in the port field; the
  // data fields it writes are not read
  always_comb begin
    wait_alloc_req = wait_entry_req;
    if (op_alloc) begin
      wait_alloc_req.op   = op_alloc_code;
      wait_alloc_req.line = op_alloc_line;
      wait_alloc_req.port = PORT_IDX_W'(op_alloc_source);
    end
  end

  assign wait_alloc = wait_entry_valid || op_alloc;

  // the arrival queue holds the request's line and its wait entry; the other fields are in the
  // wait buffer rams from the cycle of arrival
  arrival_t arrival_in;
  arrival_t arrival_head;

  assign arrival_in.line  = wait_entry_req.line;
  assign arrival_in.index = wait_index;
  assign arrival_req      = line_only(arrival_head.line);
  assign arrival_index    = arrival_head.index;

  sea_fifo #(
      .T    (arrival_t),
      .DEPTH(ARRIVAL_DEPTH)
  ) u_arrival (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (wait_entry_valid),
      .in_ready (arrival_room),
      .in_data  (arrival_in),
      .out_valid(arrival_valid),
      .out_ready(port_take),
      .out_data (arrival_head),
      // verilator lint_off PINCONNECTEMPTY
      // the ready is taken from in_ready
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // prefetches and probes take the wait buffer and the arrival queue in cycles without a port
  // request, and go down the pipeline as port ops
  assign wait_entry_valid = port_accept || pf_intake;
  assign wait_entry_req   = port_accept ? req.req : pf_intake_req;

  logic     snoop_in_room;
  logic     snoop_queued;
  h2d_snp_t snoop_queue_head;
  logic     snoop_direct;

  sea_fifo #(
      .T    (h2d_snp_t),
      .DEPTH(SNOOP_IN_DEPTH)
  ) u_snoop_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (snp.snp_valid && snp.snp_ready && !snoop_direct),
      .in_ready (snoop_in_room),
      .in_data  (snp.snp),
      .out_valid(snoop_queued),
      .out_ready(snoop_take),
      .out_data (snoop_queue_head),
      // verilator lint_off PINCONNECTEMPTY
      // the ready is taken from in_ready
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign snp.snp_ready = sweep_done && snoop_in_room;

  // a snoop meeting an empty queue goes straight to s0 to keep the queue out of its bound
  assign snoop_in_valid = snoop_queued || (snp.snp_valid && snp.snp_ready);
  assign snoop_in = snoop_queued ? snoop_queue_head : snp.snp;
  assign snoop_direct = !snoop_queued && snoop_take;

  // one wait buffer read port: the fill path first, but an s3 store or atomic that has waited
  // a cycle takes it, and the data is there when the op reaches s4. only one that hits in the
  // tags can use the array in this pass, so one that misses does not ask
  assign s3_payload   = s3_valid && s3_op.kind == OP_PORT
                        && (s3_op.req.op == REQ_STORE || s3_op.req.op == REQ_AMO) && s3_hit;
  assign read_pipe = s3_payload && (!fill_busy || payload_waited_q);
  assign payload_hold = s3_payload && !read_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      payload_waited_q <= 1'b0;
    end else begin
      payload_waited_q <= payload_hold;
    end
  end

  // s3 output register for the tag and pseudo-lru writes. a tag write waits there while s6, a
  // fill install or the sweep has the port, and s3 is held meanwhile by the same events. the
  // ways of it that another writer overtakes are dropped, as s3 built them from the ways' older
  // contents (a tag repair of a way reserved for a fill meets the install so), and the write
  // goes when no way is left
  assign s3_write_overtaken = s3_write_q && tag_write && !tag_write_s3
                              && tag_write_set == s3_write_set_q
                              && (tag_write_ways & s3_write_ways_q) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_write_q   <= 1'b0;
      plru_write_q <= 1'b0;
    end else begin
      if (s3_tag_write) s3_write_q <= 1'b1;
      else if (tag_write_s3 || (s3_write_overtaken && (s3_write_ways_q & ~tag_write_ways) == '0))
        s3_write_q <= 1'b0;
      plru_write_q <= plru_write;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_tag_write) begin
      s3_write_set_q     <= s3_op.req.line[BANK_W+:SET_W];
      s3_write_ways_q    <= s3_tag_ways;
      s3_write_entries_q <= s3_tag_entries;
    end else if (s3_write_overtaken) begin
      s3_write_ways_q <= s3_write_ways_q & ~tag_write_ways;
    end
    if (plru_write) begin
      plru_write_set_q  <= s3_op.req.line[BANK_W+:SET_W];
      plru_write_bits_q <= plru_bits;
    end
  end

  // the op that entered s3 behind the write was read without it. it waits for the patch where
  // the write touches a way its decision reads: its hit way, a way with its tag errors, the way
  // a set/way op reads, or a way the write leaves holding its line. its victim way is barred
  // from the ways of the op ahead
  always_comb begin
    s3_write_line = 1'b0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (s3_write_ways_q[w] && s3_write_entries_q[w].state != MESI_I
          && s3_write_entries_q[w].tag[TAG_W-1:0] == s3_op.req.line[LINE_ADDR_W-1:BANK_W+SET_W])
        s3_write_line = 1'b1;
    end
  end

  assign s3_write_pending = s3_write_q && s3_write_set_q == s3_op.req.line[BANK_W+:SET_W]
                            && (s3_write_line
                                || (s3_hit && s3_write_ways_q[s3_hit_way])
                                || (s3_error && (s3_write_ways_q & s3_repair_ways) != '0)
                                || (s3_op.kind == OP_SETWAY
                                    && s3_write_ways_q[s3_op.scrub_way[WAY_W-1:0]]));

  // tag write port: sweep, then s6, then a fill install, then s3 (the others hold s3)
  assign tag_write_install = install_fire && !sweep_write && !s6_tag_write;
  assign tag_write_s3 = s3_write_q && !install_fire && !sweep_write && !s6_tag_write;

  always_comb begin
    tag_write       = 1'b0;
    tag_write_set   = s3_write_set_q;
    tag_write_ways  = '0;
    tag_write_entries = s3_write_entries_q;
    plru_port_write = plru_write_q;
    plru_port_set   = plru_write_set_q;
    plru_port_bits  = plru_write_bits_q;
    if (sweep_write) begin
      tag_write       = 1'b1;
      tag_write_set   = sweep_set;
      tag_write_ways  = '1;
      tag_write_entries = '0;
      plru_port_write = 1'b1;
      plru_port_set   = sweep_set;
      plru_port_bits  = '0;
    end else if (s6_tag_write) begin
      tag_write       = 1'b1;
      tag_write_set   = s6_tag_set;
      tag_write_ways  = WAYS'(1) << s6_tag_way;
      tag_write_entries = '0;
    end else if (install_fire) begin
      tag_write       = 1'b1;
      tag_write_set   = install_set;
      tag_write_ways  = WAYS'(1) << install_way;
      for (int unsigned w = 0; w < WAYS; w++) tag_write_entries[w] = install_entry;
    end else if (s3_write_q) begin
      tag_write      = 1'b1;
      tag_write_ways = s3_write_ways_q;
    end
  end

  assign inject_tag  = ctrl.inj.arm && ctrl.inj.bank == BANK_IDX_W'(BANK_INDEX)
                       && ctrl.inj.target == INJ_TAG;
  assign inject_data = ctrl.inj.arm && ctrl.inj.bank == BANK_IDX_W'(BANK_INDEX)
                       && ctrl.inj.target == INJ_DATA;

  // flip operations are known in s2 by their wait entry, before the request fields arrive
  assign s2_flip_op = DEVICE_MEM && s2_valid && s2_op.kind == OP_PORT
                      && flip_entries[s2_op.wait_index[$clog2(WAITS)-1:0]];

  sea_bank_lookup #(
      .SETS (SETS),
      .WAYS (WAYS),
      .BANKS(BANKS),
      .FILLS(FILLS),
      .MSHRS(MSHRS_PER_BANK)
  ) u_lookup (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s0_valid              (s0_valid),
      .s0_op                 (s0_op),
      .s2_header             (s2_header),
      .s2_flip_op            (s2_flip_op),
      .s1_free               (s1_free),
      .s3_stall              (s3_stall),
      .s3_kill               (s3_kill),
      .squash                (squash),
      .tag_write_valid       (tag_write),
      .tag_write_set         (tag_write_set),
      .tag_write_ways        (tag_write_ways),
      .tag_write_entries     (tag_write_entries),
      .tag_write_s3           (tag_write_s3),
      .s3_write_entries       (s3_write_entries_q),
      .tag_write_install      (tag_write_install),
      .install_entry          (install_entry),
      .inject_arm            (inject_tag),
      .inject_double         (ctrl.inj.double_bit),
      .inject_both           (ctrl.inj.both_copies),
      .inject_bit0           (ctrl.inj.bit0),
      .inject_bit1           (ctrl.inj.bit1),
      .inject_applied        (tag_inject_applied),
      .plru_write_valid      (plru_port_write),
      .plru_write_set        (plru_port_set),
      .plru_write_bits       (plru_port_bits),
      .fill_valid            (fill_valid),
      .fill_settled          (fill_settled),
      .fill_draining          (fill_draining),
      .fill_line             (fill_line),
      .fill_way              (fill_way),
      .victim_valid          (victim_valid),
      .victim_line           (victim_line),
      .victim_draining        (victim_draining),
      .victim_acked           (victim_acked),
      .fill_alloc_valid      (fill_alloc),
      .fill_alloc_index      (fill_alloc_index),
      .fill_alloc_line       (s3_op.req.line),
      .fill_alloc_way        (fill_alloc_way),
      .victim_alloc_s3_valid (victim_alloc_s3),
      .victim_alloc_s3_index (victim_alloc_s3_index),
      .victim_alloc_s3_line  (victim_alloc_s3_line),
      .victim_alloc_s6_valid (victim_alloc_s6),
      .victim_alloc_s6_index (victim_s6_index),
      .victim_alloc_s6_line  (victim_alloc_s6_line),
      .mshr_valid            (mshr_valid),
      .mshr_fill             (mshr_fill),
      .stage_valid            (stage_valid),
      .stage_cmd              (stage_cmd),
      .queue_valid            (queue_valid),
      .queue_entry            (queue_entry),
      .s1_valid              (s1_valid),
      .s1_op                 (s1_op),
      .s2_valid              (s2_valid),
      .s2_op                 (s2_op),
      .s3_load               (s3_load),
      .s2_fill_pin            (s2_fill_pin),
      .s2_victim_pin          (s2_victim_pin),
      .s3_valid              (s3_valid),
      .s3_op                 (s3_op),
      .s3_entries            (s3_entries),
      .s3_hits               (s3_hits),
      .s3_plru               (s3_plru),
      .s3_reserved           (s3_reserved),
      .s3_held_line          (s3_held_line),
      .s3_error              (s3_error),
      .s3_error_repair       (s3_error_repair),
      .s3_repair_ways        (s3_repair_ways),
      .s3_repair_entries     (s3_repair_entries),
      .s3_error_ue_ways      (s3_error_ue_ways),
      .s3_error_uncorrectable(s3_error_uncorrectable),
      .s3_error_way          (s3_error_way),
      .s3_error_entry        (s3_error_entry),
      .s3_error_syndrome      (s3_error_syndrome),
      .s3_hit                 (s3_hit),
      .s3_hit_way             (s3_hit_way),
      .s3_hit_entry           (s3_hit_entry),
      .s3_victim_valid        (s3_victim_valid),
      .s3_victim_way          (s3_victim_way),
      .s3_victim_busy         (s3_victim_busy),
      .s3_victim_entry        (s3_victim_entry),
      .s3_owner_found         (s3_owner_found),
      .s3_owner               (s3_owner),
      .s3_fill_snoop_found    (s3_fill_snoop_found),
      .s3_fill_snoop_index    (s3_fill_snoop_index),
      .s3_victim_snoop_found  (s3_victim_snoop_found),
      .s3_victim_snoop_index  (s3_victim_snoop_index),
      .s3_fill_seen           (s3_fill_seen),
      .s3_fill_seen_draining  (s3_fill_seen_draining),
      .s3_fill_seen_settled   (s3_fill_seen_settled),
      .s3_victim_seen         (s3_victim_seen),
      .s3_victim_seen_draining(s3_victim_seen_draining),
      .s3_victim_seen_acked   (s3_victim_seen_acked),
      .s3_owner_stale         (s3_owner_stale),
      .s3_entry_stale         (s3_entry_stale)
  );

  sea_bank_confirm #(
      .BANK_INDEX(BANK_INDEX),
      .FILLS     (FILLS),
      .MSHRS     (MSHRS_PER_BANK),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_confirm (
      .s3_op                  (s3_op),
      .s3_hit                 (s3_hit),
      .s3_owner               (s3_owner),
      .s3_owner_stale         (s3_owner_stale),
      .s3_held_line           (s3_held_line),
      .s3_fill_snoop_found    (s3_fill_snoop_found),
      .s3_fill_snoop_index    (s3_fill_snoop_index),
      .s3_victim_snoop_found  (s3_victim_snoop_found),
      .s3_victim_snoop_index  (s3_victim_snoop_index),
      .s3_fill_seen           (s3_fill_seen),
      .s3_fill_seen_draining  (s3_fill_seen_draining),
      .s3_fill_seen_settled   (s3_fill_seen_settled),
      .s3_victim_seen         (s3_victim_seen),
      .s3_victim_seen_draining(s3_victim_seen_draining),
      .s3_victim_seen_acked   (s3_victim_seen_acked),
      .ring_match             (ring_match),
      .fill_valid             (fill_valid),
      .fill_draining          (fill_draining),
      .fill_settled           (fill_settled),
      .fill_retried           (fill_retried),
      .victim_valid           (victim_valid),
      .victim_draining        (victim_draining),
      .victim_acked           (victim_acked),
      .mshr_valid             (mshr_valid),
      .mshr_gen               (mshr_gen),
      .mshr_sent              (mshr_out),
      .mshr_granted           (mshr_granted),
      .mshr_fill              (mshr_fill),
      .stage_valid            (stage_valid),
      .stage_cmd              (stage_cmd),
      .queue_count            (queue_count),
      .copy_busy              (fill_copy_busy),
      .fill_held              (fill_held),
      .fill_home_sent         (fill_home_sent),
      .flip_pass_home         (bias.pass_home),
      .owner_changed          (owner_changed),
      .fill_snoop_found       (fill_snoop_found),
      .victim_found           (victim_found),
      .held                   (snoop_held),
      .held_fill              (snoop_held_fill),
      .order_blocked          (order_blocked),
      .flip_passes            (flip_passes),
      .rmw_room               (rmw_room),
      .upgrade_busy           (upgrade_busy)
  );

  // the last spare victim entry
  assign s3_victim_room = victim_s3_room && (victim_spare_two || s3_may_close);
  assign s3_victim_free = victim_free && (victim_spare_two || s3_may_close);

  sea_bank_decide #(
      .BANK_INDEX(BANK_INDEX),
      .SETS      (SETS),
      .WAYS      (WAYS),
      .BANKS     (BANKS),
      .FILLS     (FILLS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_decide (
      .s3_valid              (s3_valid),
      .s3_op                 (s3_op),
      .s3_entries            (s3_entries),
      .s3_plru               (s3_plru),
      .s3_error              (s3_error),
      .s3_error_repair       (s3_error_repair),
      .s3_repair_ways        (s3_repair_ways),
      .s3_repair_entries     (s3_repair_entries),
      .s3_error_ue_ways      (s3_error_ue_ways),
      .s3_error_uncorrectable(s3_error_uncorrectable),
      .s3_error_way          (s3_error_way),
      .s3_error_entry        (s3_error_entry),
      .s3_error_syndrome     (s3_error_syndrome),
      .s3_hit                  (s3_hit),
      .s3_hit_way              (s3_hit_way),
      .s3_hit_entry            (s3_hit_entry),
      .s3_victim_valid         (s3_victim_valid),
      .s3_victim_way           (s3_victim_way),
      .s3_victim_busy          (s3_victim_busy),
      .s3_victim_entry         (s3_victim_entry),
      .s3_owner_found          (s3_owner_found),
      .s3_owner                (s3_owner),
      .s3_fill_snoop_index     (s3_fill_snoop_index),
      .s3_victim_snoop_index   (s3_victim_snoop_index),
      .s3_entry_stale          (s3_entry_stale),
      .owner_changed           (owner_changed),
      .fill_snoop_found        (fill_snoop_found),
      .victim_found            (victim_found),
      .held                    (snoop_held),
      .held_fill               (snoop_held_fill),
      .order_blocked           (order_blocked),
      .owner_closed            (owner_closed),
      .flip_passes             (flip_passes),
      .rmw_room                (rmw_room),
      .upgrade_busy            (upgrade_busy),
      .fill_granted          (fill_granted),
      .fill_upgrade          (fill_upgrade),
      .fill_copy_lost        (fill_copy_lost),
      .fill_available        (fill_available),
      .fill_index            (fill_index),
      .victim_snooped        (victim_snooped),
      .victim_available        (s3_victim_room),
      .victim_free             (s3_victim_free),
      .victim_index          (victim_s3_index),
      .mshr_available        (mshr_available),
      .force_slot            (force_slot),
      .install_fire          (install_fire),
      .line_busy             (s3_line_busy),
      .s6_tag_write          (s6_tag_write),
      .payload_hold          (payload_hold),
      .write_pending           (s3_write_pending),
      .stall                 (s3_stall),
      .kill                  (s3_kill),
      .kill_resource         (kill_resource),
      .cmd_valid             (cmd_valid),
      .cmd                   (cmd),
      .tag_write_valid       (s3_tag_write),
      .tag_write_ways        (s3_tag_ways),
      .tag_write_entries     (s3_tag_entries),
      .plru_write_valid      (plru_write),
      .plru_write_bits       (plru_bits),
      .fill_alloc_valid      (fill_alloc),
      .fill_alloc_index      (fill_alloc_index),
      .fill_reuse_valid      (fill_reuse),
      .fill_alloc_way        (fill_alloc_way),
      .fill_alloc_upgrade    (fill_alloc_upgrade),
      .mshr_alloc_valid      (mshr_alloc),
      .mshr_alloc_op         (mshr_alloc_op),
      .victim_alloc_valid    (victim_alloc_s3),
      .victim_alloc_line     (victim_alloc_s3_line),
      .victim_reuse_valid    (victim_reuse),
      .victim_alloc_index    (victim_alloc_s3_index),
      .splice_valid          (splice_valid),
      .splice_owner          (splice_owner),
      .append_valid          (append_valid),
      .append_owner          (append_owner),
      .append_index          (append_index),
      .front_join_valid      (front_join_valid),
      .park_valid            (park_valid),
      .park_index            (park_index),
      .lost_valid            (lost_valid),
      .lost_index            (lost_index),
      .victim_snooped_valid  (victim_snooped_valid),
      .victim_snooped_index  (victim_snooped_index),
      .snoop_retry_valid     (snoop_retry_push),
      .event_hit             (event_hit),
      .event_miss            (event_miss),
      .err_valid             (s3_err_valid),
      .err                   (s3_err),
      .victim_alloc_clean    (victim_alloc_clean),
      .victim_alloc_op       (victim_alloc_op),
      .victim_alloc_source   (victim_alloc_source),
      .setway_found          (setway_found),
      .setway_line           (setway_line),
      .setway_retry          (setway_retry),
      .setway_finish         (setway_finish),
      .pf_room               (pf_room),
      .fill_pf_open          (fill_pf_open),
      .pf_issue              (pf_issue),
      .pf_drop               (pf_drop),
      .event_demand_miss     (event_demand_miss),
      .event_merge           (event_merge),
      .event_merge_fill      (event_merge_fill),
      .event_use             (event_use),
      .event_unused          (event_unused),
      .event_entry           (event_entry),
      .event_line            (event_line),
      .fill_device_bias        (fill_device_bias),
      .victim_device_bias      (victim_device_bias),
      .victim_alloc_device_bias(victim_alloc_device_bias)
  );

  sea_bank_return #(
      .FILLS(FILLS)
  ) u_return (
      .s3_valid         (s3_valid),
      .s3_op            (s3_op),
      .s2_valid         (s2_valid),
      .s2_op            (s2_op),
      .s1_valid         (s1_valid),
      .s1_op            (s1_op),
      .s3_stall         (s3_stall),
      .kill             (s3_kill),
      .fill_reuse_valid (fill_reuse),
      .front_join_valid (front_join_valid),
      .front_join_owner (append_owner),
      .front_count      (kill_front_count),
      .front_items      (kill_front_items),
      .tail_count       (kill_tail_count),
      .tail_items       (kill_tail_items),
      .owner_front_valid(owner_front_valid),
      .owner_front_owner(owner_front_owner),
      .owner_front_index(owner_front_index),
      .reentry_done     (reentry_done)
  );

  sea_bank_data #(
      .BANK_INDEX(BANK_INDEX),
      .SETS      (SETS),
      .WAYS      (WAYS)
  ) u_data (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_valid             (cmd_valid),
      .cmd                   (cmd),
      .payload               (wait_data),
      .s3_load               (s3_load),
      .s2_line               (s2_op.req.line),
      .s3_line               (s3_op.req.line),
      .s3_line_busy          (s3_line_busy),
      .stage_valid           (stage_valid),
      .stage_cmd             (stage_cmd),
      .queue_valid           (queue_valid),
      .queue_entry           (queue_entry),
      .queue_count           (queue_count),
      .force_slot            (force_slot),
      .install_valid         (install_valid),
      .install_set           (install_set),
      .install_way           (install_way),
      .install_data          (install_data),
      .install_fire          (install_fire),
      .inject_arm            (inject_data),
      .inject_double         (ctrl.inj.double_bit),
      .inject_word           (ctrl.inj.word),
      .inject_bit0           (ctrl.inj.bit0),
      .inject_bit1           (ctrl.inj.bit1),
      .inject_applied        (data_inject_applied),
      .victim_read_valid     (victim_read),
      .victim_read_index     (victim_read_index),
      .victim_read_data      (victim_read_data),
      .rsp_valid             (s6_rsp_valid),
      .rsp                   (s6_rsp),
      .rsp_data              (s6_rsp_data),
      .snoop_valid           (s6_snoop_valid),
      .snoop_rsp             (s6_snoop),
      .snoop_data            (s6_snoop_data),
      .err_valid             (s6_err_valid),
      .err                   (s6_err),
      .tag_write_valid       (s6_tag_write),
      .tag_write_set         (s6_tag_set),
      .tag_write_way         (s6_tag_way),
      .unused_valid          (s6_unused),
      .unused_entry          (s6_unused_entry),
      .unused_line           (s6_unused_line),
      .free_valid            (s6_free),
      .free_index            (s6_free_index),
      .replay_valid          (s6_replay),
      .replay_index          (s6_replay_index),
      .replay_line           (s6_replay_line),
      .scrub_valid           (s6_scrub),
      .scrub                 (s6_scrub_entry),
      .fill_copy_valid       (fill_copy),
      .fill_copy_index       (fill_copy_index),
      .copy_data             (copy_data),
      .copy_poison           (copy_poison),
      .victim_data_valid     (victim_data),
      .victim_data_index     (victim_data_index),
      .victim_alloc_valid    (victim_alloc_s6),
      .victim_alloc_line     (victim_alloc_s6_line),
      .victim_alloc_available(victim_s6_available),
      .victim_alloc_index    (victim_s6_index),
      .victim_entry_poison   (victim_entry_poison),
      .victim_entry_line     (victim_line),
      .op_done_valid         (s6_op_done_valid),
      .op_done               (s6_op_done)
  );

  // owners named by the ops in s1 to s3: the entries s2 and s3 matched, and the list a
  // re-entered op came from, which a kill returns it to
  always_comb begin
    owner_pinned = {s2_victim_pin, s2_fill_pin};
    if (s3_valid) owner_pinned = owner_pinned | {s3_victim_seen, s3_fill_seen};
    if (s1_valid && s1_op.kind == OP_PORT && s1_op.source == SRC_REENTRY) begin
      owner_pinned[owner_number(s1_op.origin)] = 1'b1;
    end
    if (s2_valid && s2_op.kind == OP_PORT && s2_op.source == SRC_REENTRY) begin
      owner_pinned[owner_number(s2_op.origin)] = 1'b1;
    end
    if (s3_valid && s3_op.kind == OP_PORT && s3_op.source == SRC_REENTRY) begin
      owner_pinned[owner_number(s3_op.origin)] = 1'b1;
    end
  end

  sea_bank_replay #(
      .FILLS     (FILLS),
      .WAITS     (WAITS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_replay (
      .clk              (clk),
      .rst_n            (rst_n),
      .s3_kill          (s3_kill),
      .kill_front_count (kill_front_count),
      .kill_front_items (kill_front_items),
      .kill_tail_count  (kill_tail_count),
      .kill_tail_items  (kill_tail_items),
      .owner_front_valid(owner_front_valid),
      .owner_front_owner(owner_front_owner),
      .owner_front_index(owner_front_index),
      .append_valid     (append_valid),
      .append_owner     (append_owner),
      .append_index     (append_index),
      .splice_valid     (splice_valid),
      .splice_owner     (splice_owner),
      .reentry_done     (reentry_done),
      .kill_q           (kill_q),
      .squash           (squash),
      .s1_valid         (s1_valid),
      .s1_op            (s1_op),
      .s2_valid         (s2_valid),
      .s2_op            (s2_op),
      .held_valid       (held_valid),
      .held_op          (held_op),
      .s3_load          (s3_load),
      .s2_ring_match    (s2_ring_match),
      .s3_line          (s3_op.req.line),
      .ring_match       (ring_match),
      .s6_replay        (s6_replay),
      .s6_replay_index  (s6_replay_index),
      .s6_replay_line   (s6_replay_line),
      .flip_entries     (flip_entries),
      .ring_front_count (ring_front_count),
      .ring_front_items (ring_front_items),
      .ring_tail_count  (ring_tail_count),
      .ring_tail_items  (ring_tail_items),
      .list_append_valid(append_valid_q),
      .list_append_owner(append_owner_q),
      .list_append_index(append_index_q),
      .list_splice_valid(splice_valid_q),
      .list_splice_owner(splice_owner_q),
      .list_front_valid (list_front_valid),
      .list_front_owner (list_front_owner),
      .list_front_index (list_front_index),
      .list_reentry_done(list_reentry_done),
      .owner_nonempty   (owner_nonempty),
      .owner_pinned     (owner_pinned),
      .fill_arrival     (fill_arrival),
      .owner_busy       (owner_busy)
  );

  sea_wait_buf #(
      .WAITS (WAITS),
      .OWNERS(OWNERS)
  ) u_wait (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (wait_alloc),
      .alloc_req         (wait_alloc_req),
      .alloc_available   (wait_available),
      .alloc_index       (wait_index),
      .read_pipe         (read_pipe),
      .read_index        (s3_op.wait_index),
      .read_data         (wait_data),
      .header_read_enable(s1_valid),
      .header_read_index (s1_op.wait_index),
      .header_read_data  (s2_header),
      .free_a_valid      (s6_free),
      .free_a_index      (s6_free_index),
      .free_b_valid      (fill_free),
      .free_b_index      (fill_free_index),
      .retried_valid     (s6_replay),
      .retried_index     (s6_replay_index),
      .append_valid      (append_valid_q),
      .append_owner      (append_owner_q),
      .append_index      (append_index_q),
      .splice_valid      (splice_valid_q),
      .splice_owner      (splice_owner_q),
      .front_valid       (list_front_valid),
      .front_owner       (list_front_owner),
      .front_index       (list_front_index),
      .peek_a_owner      (peek_a_owner),
      .peek_a_next_owner (fill_next_owner),
      .peek_a_pick_owner (fill_pick_owner),
      .peek_a_valid      (peek_a_valid),
      .peek_a_last       (peek_a_last),
      .peek_a_index      (peek_a_index),
      .peek_a_req        (peek_a_req),
      .peek_a_req_valid  (peek_a_req_valid),
      .peek_a_data_valid (peek_a_data_valid),
      .pop_a             (pop_a),
      .peek_b_owner      (peek_b_owner),
      .peek_b_valid      (peek_b_valid),
      .peek_b_index      (peek_b_index),
      .pop_b             (reentry_take),
      .owner_nonempty    (owner_nonempty),
      .ring_front_count  (ring_front_count),
      .ring_front_items  (ring_front_items),
      .ring_tail_count   (ring_tail_count),
      .ring_tail_items   (ring_tail_items),
      .ring_valid        (ring_valid),
      .ring_head_index   (ring_index),
      .issue_index       (issue_index),
      .issue_req         (ring_req),
      .issue_retried     (ring_retried),
      .ring_pop          (ring_take),
      .check_line        (s2_op.req.line),
      .check_ring_match  (s2_ring_match),
      .free_count        (wait_free)
  );

  sea_fill_buf #(
      .BANK_INDEX(BANK_INDEX),
      .FILLS     (FILLS),
      .SETS      (SETS),
      .WAYS      (WAYS),
      .BANKS     (BANKS)
  ) u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (fill_alloc),
      .alloc_target     (fill_alloc_index),
      .alloc_line       (s3_op.req.line),
      .alloc_way        (fill_alloc_way),
      .alloc_upgrade    (fill_alloc_upgrade),
      .alloc_available  (fill_available),
      .alloc_index      (fill_index),
      .grant_valid      (grant_valid),
      .grant_fill       (grant_fill),
      .grant_state      (grant_state),
      .done_fills       (done_fills),
      .beat_valid       (beat_valid),
      .beat_fill        (beat_fill),
      .beat_index       (beat_index),
      .beat_data        (beat_data),
      .beat_poison      (beat_poison),
      .retry_valid      (retry_valid),
      .retry_fill       (retry_fill),
      .copy_valid       (fill_copy),
      .copy_index       (fill_copy_index),
      .copy_data        (copy_data),
      .copy_poison      (copy_poison),
      .copy_busy        (fill_copy_busy),
      .park_valid       (park_valid),
      .park_index       (park_index),
      .park_snoop       (s3_op.snp),
      .lost_valid       (lost_valid),
      .lost_index       (lost_index),
      .release_valid    (release_valid),
      .release_snoop    (release_snoop),
      .release_take     (release_take),
      .peek_owner       (peek_a_owner),
      .peek_next_owner  (fill_next_owner),
      .peek_pick_owner  (fill_pick_owner),
      .peek_valid       (peek_a_valid),
      .peek_last        (peek_a_last),
      .peek_index       (peek_a_index),
      .peek_req         (peek_a_req),
      .peek_req_valid   (peek_a_req_valid),
      .peek_data        (wait_data),
      .peek_data_valid  (peek_a_data_valid),
      .engine_busy      (fill_busy),
      .pop              (pop_a),
      .free_valid       (fill_free),
      .free_index       (fill_free_index),
      .rsp_valid        (fill_rsp_valid),
      .rsp              (fill_rsp),
      .rsp_data         (fill_rsp_data),
      .rsp_ready        (fill_rsp_ready),
      .rsp_waiting      (fill_rsp_waiting),
      .snoop_valid      (fill_snoop_valid),
      .snoop_rsp        (fill_snoop),
      .snoop_data       (fill_snoop_data),
      .snoop_ready      (fill_snoop_ready),
      .snoop_waiting    (fill_snoop_waiting),
      .err_valid        (fill_err_valid),
      .err              (fill_err),
      .install_valid    (install_valid),
      .install_index    (install_index),
      .install_set      (install_set),
      .install_way      (install_way),
      .install_entry    (install_entry),
      .install_data     (install_data),
      .install_grant    (install_fire),
      .list_nonempty    (owner_busy[FILLS-1:0]),
      .list_arrival     (fill_arrival),
      .reentry_busy     (reentry_busy_q),
      .reentry_origin   (reentry_origin_q),
      .victim_draining  (victim_draining),
      .victim_lines     (victim_line),
      .drain_start      (fill_drain_start),
      .entry_valid      (fill_valid),
      .entry_line       (fill_line),
      .entry_way        (fill_way),
      .entry_granted    (fill_granted),
      .entry_draining   (fill_draining),
      .entry_upgrade    (fill_upgrade),
      .entry_local_ready(fill_local_ready),
      .entry_copy_lost  (fill_copy_lost),
      .entry_settled    (fill_settled),
      .entry_parked     (fill_parked),
      .entry_device_bias(fill_device_owner),
      .entry_released   (fill_released),
      .entry_prefetch   (fill_prefetch),
      .entry_pf_src     (fill_pf_src),
      .entry_pf_stream  (fill_pf_stream),
      .grant_owner      (grant_owner)
  );

  sea_victim_buf #(
      .BANK_INDEX(BANK_INDEX),
      .FILLS     (FILLS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_victim (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_s6_valid      (victim_alloc_s6),
      .alloc_s6_line       (victim_alloc_s6_line),
      .alloc_s6_available  (victim_s6_available),
      .alloc_s6_index      (victim_s6_index),
      .alloc_s3_valid      (victim_alloc_s3),
      .alloc_s3_reuse      (victim_reuse),
      .alloc_s3_reuse_index(victim_alloc_s3_index),
      .alloc_s3_line       (victim_alloc_s3_line),
      .alloc_s3_available  (victim_s3_available),
      .alloc_s3_index      (victim_s3_index),
      .data_valid          (victim_data),
      .data_index          (victim_data_index),
      .data_line           (copy_data),
      .data_poison         (copy_poison),
      .snoop_inv_valid     (victim_snooped_valid),
      .snoop_inv_index     (victim_snooped_index),
      .snoop_read_valid    (victim_read),
      .snoop_read_index    (victim_read_index),
      .snoop_read_data     (victim_read_data),
      .send_valid          (victim_send_valid),
      .send_index          (victim_send_index),
      .send_line           (victim_send_line),
      .send_taken          (victim_send_taken),
      .wb_valid            (wb_data.valid),
      .wb_ready            (wb_data.ready),
      .wb_beat             (wb_data.beat),
      .ack_valid           (victim_ack),
      .ack_index           (victim_ack_index),
      .list_nonempty       (owner_busy[OWNERS-1:FILLS]),
      .entry_closed        (victim_closed),
      .reentry_busy        (reentry_busy_q),
      .reentry_origin      (reentry_origin_q),
      .fill_draining       (fill_draining),
      .fill_lines          (fill_line),
      .fill_drain_start    (fill_drain_start),
      .entry_valid         (victim_valid),
      .entry_line          (victim_line),
      .entry_draining      (victim_draining),
      .entry_snooped       (victim_snooped),
      .entry_poison        (victim_entry_poison),
      .entry_released      (victim_released),
      .entry_acked         (victim_acked),
      .entry_unacked       (victim_unacked),
      .alloc_s3_clean      (victim_alloc_clean),
      .alloc_s3_op         (victim_alloc_op),
      .alloc_s3_source     (victim_alloc_source),
      .send_clean          (victim_send_clean),
      .op_done_valid       (ack_op_done_valid),
      .op_done             (ack_op_done),
      .alloc_s6_device     (victim_s6_device),
      .alloc_s3_device     (victim_s3_device),
      .write_valid         (devmem.wr_valid),
      .write_ready         (devmem.wr_ready),
      .write_line          (devmem.wr_line),
      .write_victim        (devmem.wr_victim),
      .write_beat          (devmem.wr_beat),
      .write_poison        (devmem.wr_poison),
      .write_data          (devmem.wr_data),
      .cancel_valid        (devmem.cancel_valid),
      .cancel_victim       (devmem.cancel_victim),
      .write_done          (devmem.wr_done),
      .write_done_victim   (devmem.wr_done_victim),
      .write_sent          (device_write_sent),
      .entry_device        (victim_device)
  );

  sea_mshr_slice #(
      .BANK_INDEX(BANK_INDEX),
      .ENTRIES   (MSHRS_PER_BANK),
      .FILLS     (FILLS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (mshr_alloc),
      .alloc_op         (mshr_alloc_op),
      .alloc_fill       (fill_alloc_index),
      .alloc_available  (mshr_available),
      .fill_local_ready (fill_local_ready),
      .fill_lines       (fill_line),
      .entry_valid      (mshr_valid),
      .entry_gen        (mshr_gen),
      .entry_sent       (mshr_sent),
      .entry_out        (mshr_out),
      .entry_granted    (mshr_granted),
      .entry_fill       (mshr_fill),
      .victim_send_valid(victim_send_valid),
      .victim_send_index(victim_send_index),
      .victim_send_line (victim_send_line),
      .victim_send_taken(victim_send_taken),
      .victim_send_clean(victim_send_clean),
      .victim_unacked   (victim_unacked),
      .victim_ack_valid (victim_ack),
      .victim_ack_index (victim_ack_index),
      .grant_valid      (grant_valid),
      .grant_fill       (grant_fill),
      .grant_state      (grant_state),
      .done_valid       (done_valid),
      .done_fills       (done_fills),
      .beat_valid       (beat_valid),
      .beat_fill        (beat_fill),
      .beat_index       (beat_index),
      .beat_data        (beat_data),
      .beat_poison      (beat_poison),
      .retry_valid      (retry_valid),
      .retry_fill       (retry_fill),
      .event_writeback  (event_writeback),
      .event_retry      (event_retry),
      .stray_rsp        (stray_rsp),
      .stray_data       (stray_data),
      .lreq             (lreq),
      .lrsp             (lrsp),
      .alloc_device     (alloc_device),
      .fill_marked      (fill_marked),
      .lookup_valid     (bias.lookup_valid),
      .lookup_ready     (bias.lookup_ready),
      .lookup_line      (bias.lookup_line),
      .lookup_mshr      (bias.lookup_mshr),
      .answer_valid     (bias.answer_valid),
      .answer_mshr      (bias.answer_mshr),
      .answer_device    (bias.answer_device),
      .read_valid       (devmem.rd_valid),
      .read_ready       (devmem.rd_ready),
      .read_line        (devmem.rd_line),
      .read_mshr        (devmem.rd_mshr),
      .read_beat_valid  (devmem.fill_valid),
      .read_beat_ready  (devmem.fill_ready),
      .read_beat_index  (devmem.fill_beat),
      .read_beat_mshr   (devmem.fill_mshr),
      .read_beat_poison (devmem.fill_poison),
      .read_beat_data   (devmem.fill_data),
      .grant_owner      (grant_owner),
      .entry_device     (mshr_device),
      .entry_resend     (mshr_resend)
  );

  // prefetch and probe intake, answers, reserve and training events
  // a prefetch completes without a response, a probe answers the walker instead of a port
  assign s6_pf_op   = stage_cmd[2].op.req.op inside {REQ_PREFETCH, REQ_PROBE};
  assign fill_pf_op = peek_a_req.op inside {REQ_PREFETCH, REQ_PROBE};

  // sea_bank_pf takes nothing while its registered count shows no more than its reserve of
  // free wait entries, so the intake needs neither the free entry search nor the port's room
  // in the d build, both of which that count implies
  logic pf_intake_open;

  assign pf_intake_open = sweep_done && arrival_room && !req.valid && !op_claim_unless_full;

  sea_bank_pf #(
      .MSHRS(MSHRS_PER_BANK),
      .FILLS(FILLS),
      .WAITS(WAITS)
  ) u_pf (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(pf_fields),
      .stride_pf(stride_pf),
      .walker_pf(walker_pf),
      .probe(probe),
      .answer(answer),
      .train(train),
      .intake_open(pf_intake_open),
      .wait_free(wait_free),
      .intake_valid(pf_intake),
      .intake_req(pf_intake_req),
      .mshr_valid(mshr_valid),
      .mshr_alloc(mshr_alloc),
      .pf_room(pf_room),
      .s3_op(s3_op),
      .fill_alloc(fill_alloc),
      .fill_alloc_upgrade(fill_alloc_upgrade),
      .fill_alloc_index(fill_alloc_index),
      .pf_issue(pf_issue),
      .pf_drop(pf_drop),
      .event_demand_miss(event_demand_miss),
      .event_merge(event_merge),
      .event_merge_fill(event_merge_fill),
      .event_use(event_use),
      .event_unused(event_unused),
      .install_fire(install_fire),
      .install_owner({1'b0, install_index}),
      .fill_perform(pop_a && peek_a_req.op inside {REQ_LOAD, REQ_STORE, REQ_AMO}),
      .fill_perform_owner(peek_a_owner),
      .event_entry(event_entry),
      .event_line(event_line),
      .s6_unused(s6_unused),
      .s6_unused_entry(s6_unused_entry),
      .s6_unused_line(s6_unused_line),
      .done_fills(done_fills),
      .fill_settled(fill_settled),
      .fill_pf_open(fill_pf_open),
      .entry_prefetch(fill_prefetch),
      .entry_pf_src(fill_pf_src),
      .entry_pf_stream(fill_pf_stream),
      .answer_in_valid   ((s6_rsp_valid && stage_cmd[2].op.req.op == REQ_PROBE)
                          || (fill_rsp_valid && peek_a_req.op == REQ_PROBE)),
      .answer_in_req(s6_rsp_valid ? stage_cmd[2].op.req : peek_a_req),
      .answer_in_resp(s6_rsp_valid ? s6_rsp.resp : fill_rsp.resp),
      .answer_in_line(s6_rsp_valid ? s6_rsp_data : fill_rsp_data)
  );

  // s3's error reports join the others from its output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_err_valid_q <= 1'b0;
    end else begin
      s3_err_valid_q <= s3_err_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_err_q <= s3_err;
  end

  // output queues and error reports
  sea_bank_outq #(
      .BANK_INDEX(BANK_INDEX)
  ) u_outq (
      .clk               (clk),
      .rst_n             (rst_n),
      .held_port         (held_port),
      .held_snoop        (held_snoop),
      .s1_valid          (s1_valid),
      .s1_op             (s1_op),
      .s2_valid          (s2_valid),
      .s2_op             (s2_op),
      .s3_valid          (s3_valid),
      .s3_op             (s3_op),
      .stage_valid       (stage_valid),
      .stage_cmd         (stage_cmd),
      .port_room         (port_room),
      .snoop_room        (snoop_room),
      .fill_rsp_ready    (fill_rsp_ready),
      .fill_snoop_ready  (fill_snoop_ready),
      .fill_rsp_waiting  (fill_rsp_waiting),
      .fill_snoop_waiting(fill_snoop_waiting),
      .s6_rsp_valid      (s6_rsp_valid),
      .s6_pf_op          (s6_pf_op),
      .s6_rsp            (s6_rsp),
      .s6_rsp_data       (s6_rsp_data),
      .fill_rsp_valid    (fill_rsp_valid),
      .fill_pf_op        (fill_pf_op),
      .fill_rsp          (fill_rsp),
      .fill_rsp_data     (fill_rsp_data),
      .s6_snoop_valid    (s6_snoop_valid),
      .s6_snoop          (s6_snoop),
      .s6_snoop_data     (s6_snoop_data),
      .fill_snoop_valid  (fill_snoop_valid),
      .fill_snoop        (fill_snoop),
      .fill_snoop_data   (fill_snoop_data),
      .rsp_valid         (rsp.valid),
      .rsp_ready         (rsp.ready),
      .rsp               (rsp.rsp),
      .rsp_count         (rsp_count),
      .snprsp_valid      (snp.rsp_valid),
      .snprsp_ready      (snp.rsp_ready),
      .snprsp            (snp.rsp),
      .snp_data_valid    (snp_data.valid),
      .snp_data_ready    (snp_data.ready),
      .snp_data          (snp_data.beat),
      .snp_count         (snp_count),
      .snoop_retry_push  (snoop_retry_push),
      .snoop_retry_valid (snoop_retry_valid),
      .retry_take        (retry_take),
      .snoop_retry_head  (snoop_retry_head),
      .s6_scrub          (s6_scrub),
      .s6_scrub_entry    (s6_scrub_entry),
      .scrub_valid       (scrub_valid),
      .scrub_take        (scrub_take),
      .scrub_head        (scrub_head),
      .stray_rsp         (stray_rsp),
      .stray_data        (stray_data),
      .fill_err_valid    (fill_err_valid),
      .fill_err          (fill_err),
      .s3_err_valid      (s3_err_valid_q),
      .s3_err            (s3_err_q),
      .s6_err_valid      (s6_err_valid),
      .s6_err            (s6_err),
      .err_valid         (ctrl.err_valid),
      .err               (ctrl.err),
      .err_lost          (ctrl.err_lost)
  );

  assign ctrl.sweep_done = sweep_done;
  assign ctrl.sweep_set  = sweep_count;

  // event pulses and the injection's done leave through registers. the arrays apply one
  // injection per arm, so the arm that stays up a cycle longer applies nothing more
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.inj_done <= 1'b0;
      ctrl.events   <= '0;
    end else begin
      ctrl.inj_done         <= tag_inject_applied || data_inject_applied;
      ctrl.events.hit       <= event_hit;
      ctrl.events.miss      <= event_miss;
      ctrl.events.snoop     <= snp.snp_valid && snp.snp_ready;
      ctrl.events.writeback <= event_writeback || device_write_sent;
      ctrl.events.retry     <= event_retry;
    end
  end

endmodule
