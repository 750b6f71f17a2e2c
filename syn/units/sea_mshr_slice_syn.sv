module sea_mshr_slice_syn
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned CAPACITY       = 64 * 1024,
    parameter  int unsigned WAYS           = 4,
    parameter  int unsigned BANKS          = 2,
    parameter  int unsigned MSHRS          = 8,
    parameter  bit          DEVICE_MEM     = 1'b1,
    localparam int unsigned BANK_INDEX     = 0,
    localparam int unsigned SETS           = CAPACITY / LINE_BYTES / WAYS / BANKS,
    localparam int unsigned MSHRS_PER_BANK = MSHRS / BANKS,
    localparam int unsigned FILLS          = MSHRS_PER_BANK + FILL_EXTRA,
    localparam int unsigned WAITS          = MSHRS_PER_BANK + WAIT_EXTRA,
    localparam int unsigned OWNERS         = FILLS + VICTIMS_PER_BANK
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                alloc_valid,
    input  d2h_req_op_e                                         alloc_op,
    input  logic        [      FILL_IDX_W-1:0]                  alloc_fill,
    output logic                                                alloc_available,
    input  logic        [           FILLS-1:0]                  fill_local_ready,
    input  logic        [           FILLS-1:0][LINE_ADDR_W-1:0] fill_lines,
    output logic        [  MSHRS_PER_BANK-1:0]                  entry_valid,
    output logic        [  MSHRS_PER_BANK-1:0][ MSHR_GEN_W-1:0] entry_gen,
    output logic        [  MSHRS_PER_BANK-1:0]                  entry_sent,
    output logic        [  MSHRS_PER_BANK-1:0]                  entry_out,
    output logic        [  MSHRS_PER_BANK-1:0]                  entry_granted,
    output logic        [  MSHRS_PER_BANK-1:0][ FILL_IDX_W-1:0] entry_fill,
    input  logic                                                victim_send_valid,
    input  logic        [    VICTIM_IDX_W-1:0]                  victim_send_index,
    input  logic        [     LINE_ADDR_W-1:0]                  victim_send_line,
    output logic                                                victim_send_taken,
    input  logic                                                victim_send_clean,
    output logic                                                victim_ack_valid,
    output logic        [    VICTIM_IDX_W-1:0]                  victim_ack_index,
    output logic                                                grant_valid,
    output logic        [      FILL_IDX_W-1:0]                  grant_fill,
    output mesi_e                                               grant_state,
    output logic                                                done_valid,
    output logic        [           FILLS-1:0]                  done_fills,
    output logic                                                beat_valid,
    output logic        [      FILL_IDX_W-1:0]                  beat_fill,
    output logic                                                beat_index,
    output logic        [          BEAT_W-1:0]                  beat_data,
    output logic                                                beat_poison,
    output logic                                                retry_valid,
    output logic        [      FILL_IDX_W-1:0]                  retry_fill,
    output logic                                                event_writeback,
    output logic                                                event_retry,
    input  logic        [VICTIMS_PER_BANK-1:0]                  victim_unacked,
    output logic                                                stray_rsp,
    output logic                                                stray_data,
    output logic                                                lreq_valid,
    input  logic                                                lreq_ready,
    output bank_lreq_t                                          lreq_req,
    input  logic                                                lrsp_rsp_valid,
    input  h2d_rsp_t                                            lrsp_rsp,
    input  logic                                                lrsp_data_valid,
    input  link_tag_t                                           lrsp_data_tag,
    input  logic                                                lrsp_data_beat,
    input  logic                                                lrsp_data_poison,
    input  logic        [          BEAT_W-1:0]                  lrsp_data,
    input  logic                                                alloc_device,
    input  logic        [           FILLS-1:0]                  fill_marked,
    output logic                                                lookup_valid,
    input  logic                                                lookup_ready,
    output logic        [     LINE_ADDR_W-1:0]                  lookup_line,
    output logic        [      MSHR_IDX_W-1:0]                  lookup_mshr,
    input  logic                                                answer_valid,
    input  logic        [      MSHR_IDX_W-1:0]                  answer_mshr,
    input  logic                                                answer_device,
    output logic                                                read_valid,
    input  logic                                                read_ready,
    output logic        [     LINE_ADDR_W-1:0]                  read_line,
    output logic        [      MSHR_IDX_W-1:0]                  read_mshr,
    input  logic                                                read_beat_valid,
    output logic                                                read_beat_ready,
    input  logic                                                read_beat_index,
    input  logic        [      MSHR_IDX_W-1:0]                  read_beat_mshr,
    input  logic                                                read_beat_poison,
    input  logic        [          BEAT_W-1:0]                  read_beat_data,
    output owner_e                                              grant_owner,
    output logic        [  MSHRS_PER_BANK-1:0]                  entry_device,
    output logic        [  MSHRS_PER_BANK-1:0]                  entry_resend
);

  logic rst_n_delayed;
  logic rst_n_sync;
  sea_lreq_if lreq_bus ();
  sea_lrsp_if lrsp_bus ();

  // reset as the top level synchronizes it
  sea_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_delayed)
  );

  assign rst_n_sync           = rst_n & rst_n_delayed;

  assign lreq_valid           = lreq_bus.valid;
  assign lreq_bus.ready       = lreq_ready;
  assign lreq_req             = lreq_bus.req;

  assign lrsp_bus.rsp_valid   = lrsp_rsp_valid;
  assign lrsp_bus.rsp         = lrsp_rsp;
  assign lrsp_bus.data_valid  = lrsp_data_valid;
  assign lrsp_bus.data_tag    = lrsp_data_tag;
  assign lrsp_bus.data_beat   = lrsp_data_beat;
  assign lrsp_bus.data_poison = lrsp_data_poison;
  assign lrsp_bus.data        = lrsp_data;

  sea_mshr_slice #(
      .BANK_INDEX(BANK_INDEX),
      .ENTRIES   (MSHRS_PER_BANK),
      .FILLS     (FILLS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_mshr (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .alloc_valid      (alloc_valid),
      .alloc_op         (alloc_op),
      .alloc_fill       (alloc_fill),
      .alloc_available  (alloc_available),
      .fill_local_ready (fill_local_ready),
      .fill_lines       (fill_lines),
      .entry_valid      (entry_valid),
      .entry_gen        (entry_gen),
      .entry_sent       (entry_sent),
      .entry_out        (entry_out),
      .entry_granted    (entry_granted),
      .entry_fill       (entry_fill),
      .victim_send_valid(victim_send_valid),
      .victim_send_index(victim_send_index),
      .victim_send_line (victim_send_line),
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
      .lreq             (lreq_bus),
      .lrsp             (lrsp_bus),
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
      .read_beat_data   (read_beat_data),
      .grant_owner      (grant_owner),
      .entry_device     (entry_device),
      .entry_resend     (entry_resend)
  );

endmodule
