module sea_host_agent_checker
  import sea_pkg::*;
#(
    parameter  int unsigned BANKS         = 4,
    parameter  bit          DEVICE_MEM    = 1'b0,
    localparam int unsigned REQ_CNT_W     = $clog2(D2H_REQ_CREDITS + 1),
    localparam int unsigned SRSP_CNT_W    = $clog2(D2H_SNPRSP_CREDITS + 1),
    localparam int unsigned DATA_CNT_W    = $clog2(D2H_DATA_CREDITS + 1),
    localparam int unsigned RSP_CNT_W     = $clog2(D2H_RSP_CREDITS + 1),
    localparam int unsigned HELD_W        = $clog2(H2D_SNP_CREDITS + 1),
    localparam int unsigned REQ_OPCODE_W  = $bits(d2h_req_op_e),
    localparam int unsigned SRSP_OPCODE_W = $bits(d2h_snprsp_op_e),
    localparam int unsigned DATA_KIND_W   = $bits(d2h_data_kind_e),
    localparam int unsigned RSP_OPCODE_W  = $bits(h2d_rsp_op_e)
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,

    input logic                     d2h_req_valid,
    input logic [ REQ_OPCODE_W-1:0] d2h_req_opcode,
    input logic                     d2h_req_credit,
    input logic                     d2h_snprsp_valid,
    input logic [SRSP_OPCODE_W-1:0] d2h_snprsp_opcode,
    input logic [     SNP_ID_W-1:0] d2h_snprsp_id,
    input logic                     d2h_snprsp_credit,
    input logic                     d2h_data_valid,
    input logic [  DATA_KIND_W-1:0] d2h_data_kind,
    input logic [   LINK_TAG_W-1:0] d2h_data_tag,
    input logic                     d2h_data_beat,
    input logic                     d2h_data_credit,
    input logic                     d2h_rsp_valid,
    input logic                     d2h_rsp_credit,
    input logic                     h2d_rsp_valid,
    input logic [ RSP_OPCODE_W-1:0] h2d_rsp_opcode,
    input logic                     h2d_rsp_credit,
    input logic                     h2d_snp_valid,
    input logic                     h2d_snp_credit,
    input logic                     h2d_data_valid,
    input logic                     h2d_data_credit,
    input logic                     h2d_req_valid,
    input logic                     h2d_req_credit,

    input logic         [BANKS-1:0] lreq_valid,
    input logic         [BANKS-1:0] lreq_ready,
    input bank_lreq_t               lreq_req            [BANKS],
    input logic         [BANKS-1:0] answer_valid,
    input logic         [BANKS-1:0] answer_ready,
    input bank_snprsp_t             answer              [BANKS],
    input logic         [BANKS-1:0] snoop_valid,
    input logic         [BANKS-1:0] snoop_ready,
    input h2d_snp_t                 snoop               [BANKS],
    input logic         [BANKS-1:0] bank_rsp_valid,
    input logic         [BANKS-1:0] bank_data_valid,
    input logic         [BANKS-1:0] snoop_beat_valid,
    input logic         [BANKS-1:0] snoop_beat_ready,
    input d2h_data_t                snoop_beat          [BANKS],
    input logic         [BANKS-1:0] writeback_beat_valid,
    input logic         [BANKS-1:0] writeback_beat_ready,
    input d2h_data_t                writeback_beat      [BANKS],
    input logic                     host_read_valid,
    input logic                     host_read_ready,
    input d2h_data_t                host_read_beat,
    input logic                     host_rsp_valid,
    input logic                     host_rsp_ready,
    input logic                     acquire_valid,
    input logic                     acquire_ready,
    input logic                     bias_grant,

    input logic [ REQ_CNT_W-1:0]             req_credits,
    input logic [SRSP_CNT_W-1:0]             snprsp_credits,
    input logic [DATA_CNT_W-1:0]             data_credits,
    input logic [ RSP_CNT_W-1:0]             rsp_credits,
    input logic [    HELD_W-1:0]             snoops_held,
    input logic [     BANKS-1:0]             snoop_queue_ready,
    input logic [     BANKS-1:0][HELD_W-1:0] snoop_queue_count
);

  localparam int unsigned MIRROR_W = 8;

  // home view of the device transmit credits, counted from the cycle after the ack
  logic [   MIRROR_W-1:0] req_mirror;
  logic [   MIRROR_W-1:0] snprsp_mirror;
  logic [   MIRROR_W-1:0] data_mirror;
  logic [   MIRROR_W-1:0] rsp_mirror;
  logic                   req_send;

  // device receive buffers as the home counts them
  logic [   MIRROR_W-1:0] rsp_outstanding;
  logic [   MIRROR_W-1:0] snp_outstanding;
  logic [   MIRROR_W-1:0] data_outstanding;
  logic [   MIRROR_W-1:0] host_req_outstanding;
  logic                   home_counting;
  logic                   snp_arrived;
  logic                   ack_now;
  logic                   reset_sent;
  logic                   ack_seen;

  logic [   MIRROR_W-1:0] queued_snoops;
  logic [2**SNP_ID_W-1:0] answer_owed;

  assign req_send = d2h_req_valid && (d2h_req_opcode != DREQ_LINK_RESET);
  assign ack_now = h2d_rsp_valid && (h2d_rsp_opcode == HRSP_LINK_RESET_ACK) && reset_sent &&
      !ack_seen;
  assign home_counting = ack_seen || ack_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_mirror           <= '0;
      snprsp_mirror        <= '0;
      data_mirror          <= '0;
      rsp_mirror           <= '0;
      rsp_outstanding      <= '0;
      host_req_outstanding <= '0;
      snp_outstanding      <= '0;
      data_outstanding     <= '0;
      reset_sent           <= 1'b0;
      ack_seen             <= 1'b0;
      snp_arrived          <= 1'b0;
    end else begin
      snp_arrived <= h2d_snp_valid && home_counting;
      req_mirror <= req_mirror + MIRROR_W'(d2h_req_credit && ack_seen) - MIRROR_W'(req_send);
      snprsp_mirror <= snprsp_mirror + MIRROR_W'(d2h_snprsp_credit && ack_seen) -
          MIRROR_W'(d2h_snprsp_valid);
      data_mirror <= data_mirror + MIRROR_W'(d2h_data_credit && ack_seen) -
          MIRROR_W'(d2h_data_valid);
      rsp_mirror <= rsp_mirror + MIRROR_W'(DEVICE_MEM && d2h_rsp_credit && ack_seen) - MIRROR_W'(d2h_rsp_valid);
      host_req_outstanding <= host_req_outstanding + MIRROR_W'(h2d_req_valid && home_counting) -
          MIRROR_W'(h2d_req_credit);
      rsp_outstanding <= rsp_outstanding + MIRROR_W'(h2d_rsp_valid && ack_seen &&
          (h2d_rsp_opcode != HRSP_LINK_RESET_ACK)) - MIRROR_W'(h2d_rsp_credit);
      snp_outstanding <= snp_outstanding + MIRROR_W'(h2d_snp_valid && home_counting) -
          MIRROR_W'(h2d_snp_credit);
      data_outstanding <= data_outstanding + MIRROR_W'(h2d_data_valid && home_counting) -
          MIRROR_W'(h2d_data_credit);
      if (d2h_req_valid && (d2h_req_opcode == DREQ_LINK_RESET)) begin
        reset_sent <= 1'b1;
      end
      if (ack_now) begin
        ack_seen <= 1'b1;
      end
    end
  end

  // no egress without a credit, and no credit beyond the receiver depth
  a_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n) req_send |-> req_mirror != '0);
  a_snprsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_snprsp_valid |-> snprsp_mirror != '0);
  a_data_credit :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_data_valid |-> data_mirror != '0);
  a_req_mirror_max :
  assert property (@(posedge clk) disable iff (!rst_n) req_mirror <= MIRROR_W'(D2H_REQ_CREDITS));
  a_snprsp_mirror_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      snprsp_mirror <= MIRROR_W'(D2H_SNPRSP_CREDITS));
  a_data_mirror_max :
  assert property (@(posedge clk) disable iff (!rst_n) data_mirror <= MIRROR_W'(D2H_DATA_CREDITS));
  a_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_rsp_valid |-> rsp_mirror != '0);
  a_rsp_mirror_max :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_mirror <= MIRROR_W'(D2H_RSP_CREDITS));
  if (!DEVICE_MEM) begin : g_h_build
    a_h_build_rsp_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !d2h_rsp_valid && !h2d_req_credit);
  end

  // counters agree with the wire
  a_req_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      MIRROR_W'(req_credits) == req_mirror - MIRROR_W'(req_send));
  a_snprsp_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      MIRROR_W'(snprsp_credits) == snprsp_mirror - MIRROR_W'(d2h_snprsp_valid));
  a_data_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      MIRROR_W'(data_credits) == data_mirror - MIRROR_W'(d2h_data_valid));
  a_rsp_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      MIRROR_W'(rsp_credits) == rsp_mirror - MIRROR_W'(d2h_rsp_valid));

  // link reset
  a_reset_before_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      d2h_req_valid && (d2h_req_opcode == DREQ_LINK_RESET) |-> !link_up && !reset_sent);
  a_no_request_before_up :
  assert property (@(posedge clk) disable iff (!rst_n) req_send |-> link_up);
  a_no_answer_before_up :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_snprsp_valid || d2h_data_valid |->
      link_up);
  a_up_on_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ack_now |=> link_up);
  a_up_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) link_up |-> ack_seen);
  a_no_credit_before_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      h2d_rsp_credit || h2d_snp_credit || h2d_data_credit || h2d_req_credit |-> link_up);
  a_no_host_rsp_before_up :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_rsp_valid |-> link_up);

  // receive credits never run ahead of the messages received
  a_rsp_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_outstanding <= MIRROR_W'(H2D_RSP_CREDITS));
  a_snp_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_outstanding <= MIRROR_W'(H2D_SNP_CREDITS));
  a_data_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_outstanding <= MIRROR_W'(H2D_DATA_CREDITS));
  a_host_req_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_outstanding <= MIRROR_W'(H2D_REQ_CREDITS));

  // snoop buffer
  always_comb begin
    queued_snoops = '0;
    for (int b = 0; b < BANKS; b++) begin
      queued_snoops = queued_snoops + MIRROR_W'(snoop_queue_count[b]);
    end
  end

  // held snoops match the home count, one input register apart
  a_snoops_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_outstanding ==
      MIRROR_W'(snoops_held) + MIRROR_W'(snp_arrived) + MIRROR_W'(h2d_snp_credit));
  a_snoops_queued :
  assert property (@(posedge clk) disable iff (!rst_n) queued_snoops <= MIRROR_W'(snoops_held));
  for (genvar b = 0; b < BANKS; b++) begin : g_queue
    a_snoop_queue_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        !snoop_queue_ready[b] |-> snoops_held == HELD_W'(H2D_SNP_CREDITS));
  end

  // one answer per snoop handed to a bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_owed <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (answer_valid[b] && answer_ready[b]) begin
          answer_owed[answer[b].id] <= 1'b0;
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        if (snoop_valid[b] && snoop_ready[b]) begin
          answer_owed[snoop[b].id] <= 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    h2d_snp_t     snoop_bank;
    bank_lreq_t   lreq_bank;
    bank_snprsp_t answer_bank;

    assign snoop_bank  = snoop[b];
    assign lreq_bank   = lreq_req[b];
    assign answer_bank = answer[b];

    a_snoop_id_unique :
    assert property (@(posedge clk) disable iff (!rst_n)
        snoop_valid[b] && snoop_ready[b] |-> !answer_owed[snoop[b].id]);
    a_answer_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        answer_valid[b] && answer_ready[b] |-> answer_owed[answer[b].id]);

    // pending offers stay put
    h2d_snp_t     snoop_last;
    bank_lreq_t   lreq_last;
    bank_snprsp_t answer_last;
    logic         snoop_waiting;
    logic         lreq_waiting;
    logic         answer_waiting;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        snoop_waiting  <= 1'b0;
        lreq_waiting   <= 1'b0;
        answer_waiting <= 1'b0;
      end else begin
        snoop_waiting  <= snoop_valid[b] && !snoop_ready[b];
        lreq_waiting   <= lreq_valid[b] && !lreq_ready[b];
        answer_waiting <= answer_valid[b] && !answer_ready[b];
      end
      snoop_last  <= snoop_bank;
      lreq_last   <= lreq_bank;
      answer_last <= answer_bank;
    end

    a_snoop_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        snoop_waiting |-> snoop_valid[b] && (snoop_bank == snoop_last));
    a_lreq_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        lreq_waiting |-> lreq_valid[b] && (lreq_bank == lreq_last));
    a_answer_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        answer_waiting |-> answer_valid[b] && (answer_bank == answer_last));
    a_lreq_ready_valid :
    assert property (@(posedge clk) disable iff (!rst_n) lreq_ready[b] |-> lreq_valid[b]);
    a_answer_ready_valid :
    assert property (@(posedge clk) disable iff (!rst_n) answer_ready[b] |-> answer_valid[b]);
    a_lreq_op :
    assert property (@(posedge clk) disable iff (!rst_n)
        lreq_valid[b] |-> lreq_req[b].op != DREQ_LINK_RESET);
  end

  a_lreq_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lreq_ready));
  a_answer_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(answer_ready));
  a_rsp_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_rsp_valid));
  a_data_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_data_valid));

  a_answer_id_known :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_snprsp_valid |-> !$isunknown(
      d2h_snprsp_id
  ));

  // beat streams into the agent hold their offer until taken
  for (genvar b = 0; b < BANKS; b++) begin : g_stream
    d2h_data_t snoop_here;
    d2h_data_t writeback_here;

    assign snoop_here     = snoop_beat[b];
    assign writeback_here = writeback_beat[b];

    d2h_data_t snoop_last_beat;
    d2h_data_t writeback_last_beat;
    logic      snoop_beat_waiting;
    logic      writeback_beat_waiting;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        snoop_beat_waiting     <= 1'b0;
        writeback_beat_waiting <= 1'b0;
      end else begin
        snoop_beat_waiting     <= snoop_beat_valid[b] && !snoop_beat_ready[b];
        writeback_beat_waiting <= writeback_beat_valid[b] && !writeback_beat_ready[b];
      end
      snoop_last_beat     <= snoop_here;
      writeback_last_beat <= writeback_here;
    end

    a_snoop_beat_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        snoop_beat_waiting |-> snoop_beat_valid[b] && (snoop_here == snoop_last_beat));
    a_writeback_beat_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        writeback_beat_waiting |-> writeback_beat_valid[b] &&
        (writeback_here == writeback_last_beat));
    a_snoop_beat_ready_valid :
    assert property (@(posedge clk) disable iff (!rst_n) snoop_beat_ready[b] |-> snoop_beat_valid[b]);
    a_writeback_beat_ready_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        writeback_beat_ready[b] |-> writeback_beat_valid[b]);
    a_snoop_beat_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        snoop_beat_valid[b] |-> snoop_here.kind == DDATA_SNOOP);
    a_writeback_beat_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        writeback_beat_valid[b] |-> writeback_here.kind == DDATA_WRITEBACK);
  end

  a_host_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_read_valid && !host_read_ready |=> host_read_valid && $stable(
      host_read_beat
  ));
  a_host_read_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_read_valid |-> host_read_beat.kind == DDATA_HOST_RD);
  a_host_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rsp_valid && !host_rsp_ready |=> host_rsp_valid);
  a_acquire_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      acquire_valid && !acquire_ready |=> acquire_valid);

  // a BiasGrant reaches the device memory unit only for a BiasAcquire that is out, and the
  // ingress count of acquires out never wraps
  logic [2:0] acquires_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) acquires_out_q <= '0;
    else acquires_out_q <= acquires_out_q + 3'(acquire_valid && acquire_ready) - 3'(bias_grant);
  end

  a_bias_grant_owed :
  assert property (@(posedge clk) disable iff (!rst_n) bias_grant |-> acquires_out_q != '0);
  a_acquires_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      acquire_valid && acquire_ready |-> acquires_out_q < 3'd3);

  // one beat a cycle, snoop data first
  logic beat_taken;
  assign beat_taken = (snoop_beat_ready != '0) || (writeback_beat_ready != '0) || host_read_ready;

  a_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {snoop_beat_ready, writeback_beat_ready, host_read_ready}
  ));
  a_snoop_data_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_taken && (snoop_beat_valid != '0) |-> snoop_beat_ready != '0);
  a_beat_on_wire :
  assert property (@(posedge clk) disable iff (!rst_n) beat_taken |=> d2h_data_valid);
  a_wire_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_data_valid |-> $past(beat_taken));

  // beat 0 before beat 1 of each line on the wire
  localparam int unsigned WB_KEYS = 2 ** (BANK_IDX_W + VICTIM_IDX_W);
  localparam int unsigned SNP_KEYS = 2 ** SNP_ID_W;
  localparam int unsigned HOST_KEYS = 2 ** HOST_TAG_W;

  link_tag_t                               wire_tag;
  logic      [BANK_IDX_W+VICTIM_IDX_W-1:0] wb_key;
  logic      [                WB_KEYS-1:0] wb_open;
  logic      [               SNP_KEYS-1:0] snoop_open;
  logic      [              HOST_KEYS-1:0] host_open;
  logic                                    wire_is_wb;
  logic                                    wire_is_snoop;
  logic                                    wire_is_host;
  logic                                    line_open_now;

  assign wire_tag = link_tag_t'(d2h_data_tag);
  assign wb_key = {wire_tag.bank, wire_tag.index[VICTIM_IDX_W-1:0]};
  assign wire_is_wb = d2h_data_valid && (d2h_data_kind == DDATA_WRITEBACK);
  assign wire_is_snoop = d2h_data_valid && (d2h_data_kind == DDATA_SNOOP);
  assign wire_is_host = d2h_data_valid && (d2h_data_kind == DDATA_HOST_RD);
  assign line_open_now = (wire_is_wb && wb_open[wb_key]) ||
      (wire_is_snoop && snoop_open[d2h_data_tag[SNP_ID_W-1:0]]) ||
      (wire_is_host && host_open[d2h_data_tag[HOST_TAG_W-1:0]]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_open    <= '0;
      snoop_open <= '0;
      host_open  <= '0;
    end else begin
      if (wire_is_wb) begin
        wb_open[wb_key] <= !d2h_data_beat;
      end
      if (wire_is_snoop) begin
        snoop_open[d2h_data_tag[SNP_ID_W-1:0]] <= !d2h_data_beat;
      end
      if (wire_is_host) begin
        host_open[d2h_data_tag[HOST_TAG_W-1:0]] <= !d2h_data_beat;
      end
    end
  end

  a_beat_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      d2h_data_valid |-> wire_is_wb || wire_is_snoop || (wire_is_host && DEVICE_MEM));
  a_beat_zero_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      d2h_data_valid && !d2h_data_beat |-> !line_open_now);
  a_beat_one_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      d2h_data_valid && d2h_data_beat |-> line_open_now);
  a_writeback_tag_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      wire_is_wb |-> wire_tag.victim && (32'(wire_tag.index) < VICTIMS_PER_BANK) &&
      (wire_tag.gen == '0) && (32'(wire_tag.bank) < BANKS));
  a_snoop_tag_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      wire_is_snoop |-> d2h_data_tag[LINK_TAG_W-1:SNP_ID_W] == '0);
  a_host_tag_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      wire_is_host |-> d2h_data_tag[LINK_TAG_W-1:HOST_TAG_W] == '0);

  // a snoop credit returns only after its whole answer is on the wire
  logic [SNP_KEYS-1:0] answer_header_seen;
  logic [SNP_KEYS-1:0] answer_with_data;
  logic [SNP_KEYS-1:0] answer_last_seen;
  logic [MIRROR_W-1:0] answers_complete;
  logic                header_completes;
  logic                beat_completes;
  logic                header_has_data;
  logic [SNP_ID_W-1:0] beat_id;
  logic                last_beat;
  logic                same_cycle;

  assign header_has_data = (d2h_snprsp_opcode == SRSP_I_FWD_M) ||
      (d2h_snprsp_opcode == SRSP_S_FWD_M);
  assign beat_id = d2h_data_tag[SNP_ID_W-1:0];
  assign last_beat = wire_is_snoop && d2h_data_beat;
  assign same_cycle = d2h_snprsp_valid && last_beat && (beat_id == d2h_snprsp_id);
  assign header_completes = d2h_snprsp_valid && (!header_has_data ||
      answer_last_seen[d2h_snprsp_id] || same_cycle);
  assign beat_completes = last_beat && !same_cycle && answer_header_seen[beat_id] &&
      answer_with_data[beat_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_header_seen <= '0;
      answer_with_data   <= '0;
      answer_last_seen   <= '0;
      answers_complete   <= '0;
    end else begin
      if (d2h_snprsp_valid) begin
        answer_header_seen[d2h_snprsp_id] <= !header_completes;
        answer_with_data[d2h_snprsp_id]   <= header_has_data;
        answer_last_seen[d2h_snprsp_id]   <= 1'b0;
      end
      if (last_beat && !same_cycle) begin
        answer_last_seen[beat_id] <= !beat_completes;
        if (beat_completes) begin
          answer_header_seen[beat_id] <= 1'b0;
        end
      end
      answers_complete <= answers_complete + MIRROR_W'(header_completes) +
          MIRROR_W'(beat_completes) - MIRROR_W'(h2d_snp_credit);
    end
  end

  a_snoop_credit_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_snp_credit |-> answers_complete != '0);
  a_snoop_answer_data_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      d2h_snprsp_valid && !header_has_data |-> !answer_last_seen[d2h_snprsp_id]);

endmodule
