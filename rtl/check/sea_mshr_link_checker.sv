module sea_mshr_link_checker
  import sea_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0,
    parameter int unsigned ENTRIES    = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                                          lreq_valid,
    input logic                                          lreq_ready,
    input bank_lreq_t                                    lreq,
    input logic                                          lrsp_valid,
    input h2d_rsp_t                                      lrsp,
    input logic                                          lrsp_data_valid,
    input link_tag_t                                     lrsp_data_tag,
    input logic       [     ENTRIES-1:0]                 entry_valid,
    input logic       [     ENTRIES-1:0][MSHR_GEN_W-1:0] entry_gen,
    input logic                                          grant_valid,
    input owner_e                                        grant_owner,
    input logic                                          retry_valid,
    input logic                                          victim_ack_valid,
    input logic       [VICTIM_IDX_W-1:0]                 victim_ack_index,
    input logic                                          stray_rsp,
    input logic                                          stray_data
);

  localparam int unsigned INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  // each mshr's request as the link took it, and what has answered it since
  logic        [         ENTRIES-1:0] out_q;
  logic        [         ENTRIES-1:0] answered_q;
  logic        [         ENTRIES-1:0] beat_seen_q;
  d2h_req_op_e                        op_q           [ENTRIES];
  logic        [VICTIMS_PER_BANK-1:0] wb_out_q;

  logic                               rsp_named;
  logic        [         INDEX_W-1:0] rsp_index;
  logic        [         INDEX_W-1:0] data_index;
  logic        [         INDEX_W-1:0] pop_index;
  logic                               rsp_grant;
  logic                               state_allowed;
  logic                               beat_with_rsp;
  logic                               grant_expected;
  logic                               retry_expected;
  logic                               link_beat;

  assign rsp_index = lrsp.tag.index[INDEX_W-1:0];
  assign data_index = lrsp_data_tag.index[INDEX_W-1:0];
  assign pop_index = lreq.tag.index[INDEX_W-1:0];
  assign link_beat = lrsp_data_valid && !stray_data;

  assign rsp_named = lrsp_valid && !lrsp.tag.victim && lrsp.tag.bank == BANK_IDX_W'(BANK_INDEX)
                     && 32'(lrsp.tag.index) < ENTRIES && entry_valid[rsp_index]
                     && entry_gen[rsp_index] == lrsp.tag.gen && out_q[rsp_index]
                     && !answered_q[rsp_index];
  assign rsp_grant = lrsp.op inside {HRSP_GRANT_S, HRSP_GRANT_E, HRSP_GRANT_M};

  always_comb begin
    case (op_q[rsp_index])
      DREQ_RD_SHARED: state_allowed = lrsp.op != HRSP_GRANT_M && lrsp.with_data;
      DREQ_RD_OWN:    state_allowed = lrsp.op != HRSP_GRANT_S && lrsp.with_data;
      default:        state_allowed = lrsp.op == HRSP_GRANT_M;
    endcase
  end

  assign beat_with_rsp = lrsp_data_valid && lrsp_data_tag == lrsp.tag;
  assign grant_expected = rsp_named && rsp_grant && state_allowed;
  assign retry_expected = rsp_named && lrsp.op == HRSP_RETRY && !beat_seen_q[rsp_index]
                          && !beat_with_rsp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_q       <= '0;
      answered_q  <= '0;
      beat_seen_q <= '0;
      wb_out_q    <= '0;
    end else begin
      for (int unsigned m = 0; m < ENTRIES; m++) begin
        if (!entry_valid[m]) begin
          out_q[m]       <= 1'b0;
          answered_q[m]  <= 1'b0;
          beat_seen_q[m] <= 1'b0;
        end
      end
      if (link_beat) beat_seen_q[data_index] <= 1'b1;
      if (grant_valid && grant_owner == OWNER_HOST) answered_q[rsp_index] <= 1'b1;
      if (retry_valid) out_q[rsp_index] <= 1'b0;
      if (lreq_valid && lreq_ready && !lreq.tag.victim) begin
        out_q[pop_index]       <= 1'b1;
        answered_q[pop_index]  <= 1'b0;
        beat_seen_q[pop_index] <= 1'b0;
      end
      if (victim_ack_valid) wb_out_q[victim_ack_index] <= 1'b0;
      if (lreq_valid && lreq_ready && lreq.tag.victim) begin
        wb_out_q[lreq.tag.index[VICTIM_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lreq_valid && lreq_ready && !lreq.tag.victim) op_q[pop_index] <= lreq.op;
  end

  // a response is taken exactly when it answers a request the link has taken and fits it
  link_grant_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && grant_owner == OWNER_HOST |-> grant_expected);
  link_grant_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) grant_expected |-> grant_valid);
  link_retry_taken :
  assert property (@(posedge clk) disable iff (!rst_n) retry_valid |-> retry_expected);
  link_retry_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) retry_expected |-> retry_valid);
  link_misfit_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrsp_valid && !lrsp.tag.victim && !grant_expected && !retry_expected |-> stray_rsp);

  // a WbAck only for a writeback whose header has left
  link_ack_after_send :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_ack_valid |-> wb_out_q[victim_ack_index]);

endmodule
