module sea_host_agent_checker
  import sea_pkg::*;
#(
    parameter  int unsigned BANKS        = 4,
    localparam int unsigned REQ_CNT_W    = $clog2(D2H_REQ_CREDITS + 1),
    localparam int unsigned SRSP_CNT_W   = $clog2(D2H_SNPRSP_CREDITS + 1),
    localparam int unsigned DATA_CNT_W   = $clog2(D2H_DATA_CREDITS + 1),
    localparam int unsigned HELD_W       = $clog2(H2D_SNP_CREDITS + 1),
    localparam int unsigned LINE_CNT_W   = 2,
    localparam int unsigned REQ_OPCODE_W = $bits(d2h_req_op_e),
    localparam int unsigned DATA_KIND_W  = $bits(d2h_data_kind_e),
    localparam int unsigned RSP_OPCODE_W = $bits(h2d_rsp_op_e)
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,

    input logic                    d2h_req_valid,
    input logic [REQ_OPCODE_W-1:0] d2h_req_opcode,
    input logic                    d2h_req_credit,
    input logic                    d2h_snprsp_valid,
    input logic [    SNP_ID_W-1:0] d2h_snprsp_id,
    input logic                    d2h_snprsp_credit,
    input logic                    d2h_data_valid,
    input logic [ DATA_KIND_W-1:0] d2h_data_kind,
    input logic [  LINK_TAG_W-1:0] d2h_data_tag,
    input logic                    d2h_data_beat,
    input logic                    d2h_data_credit,
    input logic                    h2d_rsp_valid,
    input logic [RSP_OPCODE_W-1:0] h2d_rsp_opcode,
    input logic                    h2d_rsp_credit,
    input logic                    h2d_snp_valid,
    input logic                    h2d_snp_credit,
    input logic                    h2d_data_valid,
    input logic                    h2d_data_credit,

    input logic         [BANKS-1:0] lreq_valid,
    input logic         [BANKS-1:0] lreq_ready,
    input bank_lreq_t               lreq_req       [BANKS],
    input logic         [BANKS-1:0] answer_valid,
    input logic         [BANKS-1:0] answer_ready,
    input bank_snprsp_t             answer         [BANKS],
    input logic         [BANKS-1:0] snoop_valid,
    input logic         [BANKS-1:0] snoop_ready,
    input h2d_snp_t                 snoop          [BANKS],
    input logic         [BANKS-1:0] bank_rsp_valid,
    input logic         [BANKS-1:0] bank_data_valid,

    input logic [ REQ_CNT_W-1:0]             req_credits,
    input logic [SRSP_CNT_W-1:0]             snprsp_credits,
    input logic [DATA_CNT_W-1:0]             data_credits,
    input logic [DATA_CNT_W-1:0]             data_reserved,
    input logic [LINE_CNT_W-1:0]             snoop_lines_queued,
    input logic [LINE_CNT_W-1:0]             writeback_lines_queued,
    input logic                              line_open,
    input logic [    HELD_W-1:0]             snoops_held,
    input logic [     BANKS-1:0]             snoop_queue_ready,
    input logic [     BANKS-1:0][HELD_W-1:0] snoop_queue_count
);

  localparam int unsigned MIRROR_W = 8;

  // home view of the device transmit credits, counted from the cycle after the ack
  logic [   MIRROR_W-1:0] req_mirror;
  logic [   MIRROR_W-1:0] snprsp_mirror;
  logic [   MIRROR_W-1:0] data_mirror;
  logic                   req_send;

  // device receive buffers as the home counts them
  logic [   MIRROR_W-1:0] rsp_outstanding;
  logic [   MIRROR_W-1:0] snp_outstanding;
  logic [   MIRROR_W-1:0] data_outstanding;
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
      req_mirror       <= '0;
      snprsp_mirror    <= '0;
      data_mirror      <= '0;
      rsp_outstanding  <= '0;
      snp_outstanding  <= '0;
      data_outstanding <= '0;
      reset_sent       <= 1'b0;
      ack_seen         <= 1'b0;
      snp_arrived      <= 1'b0;
    end else begin
      snp_arrived <= h2d_snp_valid && home_counting;
      req_mirror <= req_mirror + MIRROR_W'(d2h_req_credit && ack_seen) - MIRROR_W'(req_send);
      snprsp_mirror <= snprsp_mirror + MIRROR_W'(d2h_snprsp_credit && ack_seen) -
          MIRROR_W'(d2h_snprsp_valid);
      data_mirror <= data_mirror + MIRROR_W'(d2h_data_credit && ack_seen) -
          MIRROR_W'(d2h_data_valid);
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

  // counters agree with the wire
  a_req_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      MIRROR_W'(req_credits) == req_mirror - MIRROR_W'(req_send));
  a_snprsp_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      MIRROR_W'(snprsp_credits) == snprsp_mirror - MIRROR_W'(d2h_snprsp_valid));
  a_data_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) data_reserved <= data_credits);
  a_data_reserved_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_reserved == DATA_CNT_W'(BEATS_PER_LINE) *
      (DATA_CNT_W'(snoop_lines_queued) + DATA_CNT_W'(writeback_lines_queued)) -
      DATA_CNT_W'(line_open));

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
      h2d_rsp_credit || h2d_snp_credit || h2d_data_credit |-> link_up);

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

  // the two beats of a line leave back to back
  logic                              first_beat;
  logic                              second_beat;
  logic [LINK_TAG_W+DATA_KIND_W-1:0] beat_header;
  logic                              answer_id_known;

  assign first_beat      = d2h_data_valid && !d2h_data_beat;
  assign second_beat     = d2h_data_valid && d2h_data_beat;
  assign beat_header     = {d2h_data_tag, d2h_data_kind};
  assign answer_id_known = !$isunknown(d2h_snprsp_id);

  a_beat_pair :
  assert property (@(posedge clk) disable iff (!rst_n) first_beat |=> second_beat);
  a_beat_header_held :
  assert property (@(posedge clk) disable iff (!rst_n) first_beat |=> $stable(beat_header));
  a_beat_follows :
  assert property (@(posedge clk) disable iff (!rst_n) second_beat |-> $past(first_beat));
  a_answer_id_known :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_snprsp_valid |-> answer_id_known);

endmodule
