module sea_mshr_formal
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned ENTRIES    = 3,
    parameter int unsigned FILLS      = 4,
    parameter bit          DEVICE_MEM = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                               alloc_valid,
    input d2h_req_op_e                        alloc_op,
    input logic        [      FILL_IDX_W-1:0] alloc_fill,
    input logic        [           FILLS-1:0] fill_local_ready,
    input logic                               victim_send_valid,
    input logic        [    VICTIM_IDX_W-1:0] victim_send_index,
    input logic                               victim_send_clean,
    input logic        [VICTIMS_PER_BANK-1:0] victim_unacked,
    input logic                               lreq_ready,
    input logic                               lrsp_valid,
    input h2d_rsp_t                           lrsp,
    input logic                               lrsp_data_valid,
    input link_tag_t                          lrsp_data_tag,
    input logic                               lrsp_data_beat,
    input logic                               lrsp_data_poison,
    input logic                               alloc_device,
    input logic        [           FILLS-1:0] fill_marked,
    input logic                               lookup_ready,
    input logic                               answer_valid,
    input logic        [      MSHR_IDX_W-1:0] answer_mshr,
    input logic                               answer_device,
    input logic                               read_ready,
    input logic                               read_beat_valid,
    input logic                               read_beat_index,
    input logic        [      MSHR_IDX_W-1:0] read_beat_mshr,
    input logic                               read_beat_poison
);

  logic                                      alloc_available;
  logic   [     ENTRIES-1:0]                 entry_valid;
  logic   [     ENTRIES-1:0][MSHR_GEN_W-1:0] entry_gen;
  logic   [     ENTRIES-1:0]                 entry_sent;
  logic   [     ENTRIES-1:0]                 entry_out;
  logic   [     ENTRIES-1:0]                 entry_granted;
  logic   [     ENTRIES-1:0][FILL_IDX_W-1:0] entry_fill;
  logic   [     ENTRIES-1:0]                 entry_device;
  logic   [     ENTRIES-1:0]                 entry_resend;
  logic                                      victim_send_taken;
  logic                                      victim_ack_valid;
  logic   [VICTIM_IDX_W-1:0]                 victim_ack_index;
  logic                                      grant_valid;
  logic   [  FILL_IDX_W-1:0]                 grant_fill;
  mesi_e                                     grant_state;
  owner_e                                    grant_owner;
  logic                                      done_valid;
  logic   [       FILLS-1:0]                 done_fills;
  logic                                      beat_valid;
  logic   [  FILL_IDX_W-1:0]                 beat_fill;
  logic                                      beat_index;
  logic   [      BEAT_W-1:0]                 beat_data;
  logic                                      beat_poison;
  logic                                      retry_valid;
  logic   [  FILL_IDX_W-1:0]                 retry_fill;
  logic                                      event_writeback;
  logic                                      event_retry;
  logic                                      stray_rsp;
  logic                                      stray_data;
  logic                                      lookup_valid;
  logic   [ LINE_ADDR_W-1:0]                 lookup_line;
  logic   [  MSHR_IDX_W-1:0]                 lookup_mshr;
  logic                                      read_valid;
  logic   [ LINE_ADDR_W-1:0]                 read_line;
  logic   [  MSHR_IDX_W-1:0]                 read_mshr;
  logic                                      read_beat_ready;
  logic                                      reset_seen = 1'b0;

  sea_lreq_if lreq ();
  sea_lrsp_if lresp ();

  assign lreq.ready        = lreq_ready;
  assign lresp.rsp_valid   = lrsp_valid;
  assign lresp.rsp         = lrsp;
  assign lresp.data_valid  = lrsp_data_valid;
  assign lresp.data_tag    = lrsp_data_tag;
  assign lresp.data_beat   = lrsp_data_beat;
  assign lresp.data_poison = lrsp_data_poison;
  assign lresp.data        = '0;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  starts_in_reset :
  assume property (@(posedge clk) reset_seen || !rst_n);

  // line and data values pass through the slice and reach no property, so they are tied off
  sea_mshr_slice #(
      .BANK_INDEX(0),
      .ENTRIES   (ENTRIES),
      .FILLS     (FILLS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (alloc_valid),
      .alloc_op         (alloc_op),
      .alloc_fill       (alloc_fill),
      .alloc_available  (alloc_available),
      .fill_local_ready (fill_local_ready),
      .fill_lines       ('0),
      .entry_valid      (entry_valid),
      .entry_gen        (entry_gen),
      .entry_sent       (entry_sent),
      .entry_out        (entry_out),
      .entry_granted    (entry_granted),
      .entry_fill       (entry_fill),
      .victim_send_valid(victim_send_valid),
      .victim_send_index(victim_send_index),
      .victim_send_line ('0),
      .victim_send_taken(victim_send_taken),
      .victim_send_clean(victim_send_clean),
      .victim_ack_valid (victim_ack_valid),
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
      .victim_unacked   (victim_unacked),
      .stray_rsp        (stray_rsp),
      .stray_data       (stray_data),
      .lreq             (lreq),
      .lrsp             (lresp),
      .alloc_device     (alloc_device),
      .fill_marked      (fill_marked),
      .lookup_valid     (lookup_valid),
      .lookup_ready     (lookup_ready),
      .lookup_line      (lookup_line),
      .lookup_mshr      (lookup_mshr),
      .answer_valid     (answer_valid),
      .answer_mshr      (answer_mshr),
      .answer_device    (answer_device),
      .read_valid       (read_valid),
      .read_ready       (read_ready),
      .read_line        (read_line),
      .read_mshr        (read_mshr),
      .read_beat_valid  (read_beat_valid),
      .read_beat_ready  (read_beat_ready),
      .read_beat_index  (read_beat_index),
      .read_beat_mshr   (read_beat_mshr),
      .read_beat_poison (read_beat_poison),
      .read_beat_data   ('0),
      .grant_owner      (grant_owner),
      .entry_device     (entry_device),
      .entry_resend     (entry_resend)
  );

  bind sea_mshr_slice sea_mshr_formal_checker #(
      .ENTRIES      (ENTRIES),
      .FILLS        (FILLS),
      .ASSUME_INPUTS(1'b1)
  ) u_formal_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid    (alloc_valid),
      .alloc_fill     (alloc_fill),
      .alloc_available(alloc_available),
      .entry_valid    (entry_valid),
      .entry_granted  (entry_granted),
      .entry_fill     (entry_fill),
      .grant_valid    (grant_valid),
      .grant_fill     (grant_fill),
      .retry_valid    (retry_valid),
      .retry_fill     (retry_fill),
      .done_valid     (done_valid),
      .done_fills     (done_fills),
      .read_valid     (read_valid),
      .read_ready     (read_ready),
      .read_mshr      (read_mshr),
      .read_beat_valid(read_beat_valid),
      .read_beat_ready(read_beat_ready),
      .read_beat_index(read_beat_index),
      .read_beat_mshr (read_beat_mshr)
  );

endmodule
