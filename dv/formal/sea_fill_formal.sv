module sea_fill_formal
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned FILLS     = 3,
    // line bits told apart in the proof
    parameter  int unsigned LINE_BITS = 2,
    parameter  int unsigned SETS      = 4,
    parameter  int unsigned WAYS      = 4,
    localparam int unsigned WAY_W     = $clog2(WAYS),
    localparam int unsigned SET_W     = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,

    input logic alloc_valid,
    input logic [FILL_IDX_W-1:0] alloc_target,
    input logic [LINE_BITS-1:0] alloc_line,
    input logic [WAY_W-1:0] alloc_way,
    input logic alloc_upgrade,
    input logic grant_valid,
    input logic [FILL_IDX_W-1:0] grant_fill,
    input mesi_e grant_state,
    input logic [FILLS-1:0] done_fills,
    input logic beat_valid,
    input logic [FILL_IDX_W-1:0] beat_fill,
    input logic beat_index,
    input logic beat_poison,
    input logic retry_valid,
    input logic [FILL_IDX_W-1:0] retry_fill,
    input logic copy_valid,
    input logic [FILL_IDX_W-1:0] copy_index,
    input logic copy_poison,
    input logic park_valid,
    input logic [FILL_IDX_W-1:0] park_index,
    input h2d_snp_t park_snoop,
    input logic lost_valid,
    input logic [FILL_IDX_W-1:0] lost_index,
    input logic release_take,
    input logic peek_valid,
    input logic [WAIT_IDX_W-1:0] peek_index,
    input pipe_req_t peek_req,
    input logic peek_req_valid,
    input logic peek_data_valid,
    input logic rsp_ready,
    input logic snoop_ready,
    input logic install_grant,
    input logic [FILLS-1:0] list_nonempty,
    input logic [FILLS-1:0] list_arrival,
    input logic reentry_busy,
    input owner_t reentry_origin,
    input logic [VICTIMS_PER_BANK-1:0] victim_draining,
    input logic [VICTIMS_PER_BANK-1:0][LINE_BITS-1:0] victim_lines,
    input logic [FILLS-1:0] entry_prefetch,
    input logic [FILLS-1:0] entry_pf_src,
    input owner_e grant_owner
);

  logic alloc_available;
  logic [FILL_IDX_W-1:0] alloc_index;
  logic copy_busy;
  logic release_valid;
  h2d_snp_t release_snoop;
  logic [FILL_IDX_W:0] peek_owner;
  logic [FILL_IDX_W:0] peek_next_owner;
  logic engine_busy;
  logic pop;
  logic free_valid;
  logic [WAIT_IDX_W-1:0] free_index;
  logic rsp_valid;
  rsp_head_t rsp;
  logic [LINE_W-1:0] rsp_data;
  logic rsp_waiting;
  logic snoop_valid;
  snoop_head_t snoop_rsp;
  logic [LINE_W-1:0] snoop_data;
  logic snoop_waiting;
  logic err_valid;
  err_report_t err;
  logic install_valid;
  logic [SET_W-1:0] install_set;
  logic [WAY_W-1:0] install_way;
  tag_entry_t install_entry;
  logic [LINE_W-1:0] install_data;
  logic drain_start;
  logic [FILLS-1:0] entry_valid;
  logic [FILLS-1:0][LINE_ADDR_W-1:0] entry_line;
  logic [FILLS-1:0][WAY_W-1:0] entry_way;
  logic [FILLS-1:0] entry_granted;
  logic [FILLS-1:0] entry_draining;
  logic [FILLS-1:0] entry_upgrade;
  logic [FILLS-1:0] entry_local_ready;
  logic [FILLS-1:0] entry_copy_lost;
  logic [FILLS-1:0] entry_settled;
  logic [FILLS-1:0] entry_parked;
  logic [FILLS-1:0] entry_device_bias;
  logic entry_released;
  logic [VICTIMS_PER_BANK-1:0][LINE_ADDR_W-1:0] victim_lines_wide;
  logic reset_seen = 1'b0;

  for (genvar v = 0; v < VICTIMS_PER_BANK; v++) begin : g_victim
    assign victim_lines_wide[v] = LINE_ADDR_W'(victim_lines[v]);
  end

  // the proof starts in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  starts_in_reset :
  assume property (@(posedge clk) reset_seen || !rst_n);

  // line data reaches no property, so it is tied off
  sea_fill_buf #(
      .BANK_INDEX(0),
      .FILLS     (FILLS),
      .SETS      (SETS),
      .WAYS      (WAYS),
      .BANKS     (1)
  ) u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (alloc_valid),
      .alloc_target     (alloc_target),
      .alloc_line       (LINE_ADDR_W'(alloc_line)),
      .alloc_way        (alloc_way),
      .alloc_upgrade    (alloc_upgrade),
      .alloc_available  (alloc_available),
      .alloc_index      (alloc_index),
      .grant_valid      (grant_valid),
      .grant_fill       (grant_fill),
      .grant_state      (grant_state),
      .done_fills       (done_fills),
      .beat_valid       (beat_valid),
      .beat_fill        (beat_fill),
      .beat_index       (beat_index),
      .beat_data        ('0),
      .beat_poison      (beat_poison),
      .retry_valid      (retry_valid),
      .retry_fill       (retry_fill),
      .copy_valid       (copy_valid),
      .copy_index       (copy_index),
      .copy_data        ('0),
      .copy_poison      (copy_poison),
      .copy_busy        (copy_busy),
      .park_valid       (park_valid),
      .park_index       (park_index),
      .park_snoop       (park_snoop),
      .lost_valid       (lost_valid),
      .lost_index       (lost_index),
      .release_valid    (release_valid),
      .release_snoop    (release_snoop),
      .release_take     (release_take),
      .peek_owner       (peek_owner),
      .peek_next_owner  (peek_next_owner),
      .peek_valid       (peek_valid),
      .peek_index       (peek_index),
      .peek_req         (peek_req),
      .peek_req_valid   (peek_req_valid),
      .peek_data        ('0),
      .peek_data_valid  (peek_data_valid),
      .engine_busy      (engine_busy),
      .pop              (pop),
      .free_valid       (free_valid),
      .free_index       (free_index),
      .rsp_valid        (rsp_valid),
      .rsp              (rsp),
      .rsp_data         (rsp_data),
      .rsp_ready        (rsp_ready),
      .rsp_waiting      (rsp_waiting),
      .snoop_valid      (snoop_valid),
      .snoop_rsp        (snoop_rsp),
      .snoop_data       (snoop_data),
      .snoop_ready      (snoop_ready),
      .snoop_waiting    (snoop_waiting),
      .err_valid        (err_valid),
      .err              (err),
      .install_valid    (install_valid),
      .install_set      (install_set),
      .install_way      (install_way),
      .install_entry    (install_entry),
      .install_data     (install_data),
      .install_grant    (install_grant),
      .list_nonempty    (list_nonempty),
      .list_arrival     (list_arrival),
      .reentry_busy     (reentry_busy),
      .reentry_origin   (reentry_origin),
      .victim_draining  (victim_draining),
      .victim_lines     (victim_lines_wide),
      .drain_start      (drain_start),
      .entry_valid      (entry_valid),
      .entry_line       (entry_line),
      .entry_way        (entry_way),
      .entry_granted    (entry_granted),
      .entry_draining   (entry_draining),
      .entry_upgrade    (entry_upgrade),
      .entry_local_ready(entry_local_ready),
      .entry_copy_lost  (entry_copy_lost),
      .entry_settled    (entry_settled),
      .entry_parked     (entry_parked),
      .entry_device_bias(entry_device_bias),
      .entry_released   (entry_released),
      .entry_prefetch   (entry_prefetch),
      .entry_pf_src     (entry_pf_src),
      .entry_pf_stream  ('0),
      .grant_owner      (grant_owner)
  );

  bind sea_fill_buf sea_fill_formal_checker #(
      .FILLS        (FILLS),
      .ASSUME_INPUTS(1'b1)
  ) u_formal_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid    (alloc_valid),
      .alloc_target   (alloc_target),
      .alloc_line     (alloc_line),
      .alloc_available(alloc_available),
      .alloc_index    (alloc_index),
      .entry_valid    (entry_valid),
      .entry_line     (entry_line),
      .entry_draining (entry_draining),
      .entry_settled  (entry_settled),
      .entry_parked   (entry_parked),
      .list_nonempty  (list_nonempty),
      .grant_valid    (grant_valid),
      .grant_fill     (grant_fill),
      .beat_valid     (beat_valid),
      .beat_fill      (beat_fill),
      .done_fills     (done_fills),
      .retry_valid    (retry_valid),
      .retry_fill     (retry_fill),
      .install_valid  (install_valid),
      .install_grant  (install_grant),
      .park_valid     (park_valid),
      .park_index     (park_index),
      .release_valid  (release_valid),
      .release_take   (release_take)
  );

endmodule
