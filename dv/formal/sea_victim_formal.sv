module sea_victim_formal
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned FILLS      = 2,
    parameter bit          DEVICE_MEM = 1'b0,
    // line bits told apart in the proof
    parameter int unsigned LINE_BITS  = 2
) (
    input logic clk,
    input logic rst_n,

    input logic alloc_s6_valid,
    input logic [LINE_BITS-1:0] alloc_s6_line,
    input logic alloc_s3_valid,
    input logic alloc_s3_reuse,
    input logic [VICTIM_IDX_W-1:0] alloc_s3_reuse_index,
    input logic [LINE_BITS-1:0] alloc_s3_line,
    input logic data_valid,
    input logic [VICTIM_IDX_W-1:0] data_index,
    input logic data_poison,
    input logic snoop_inv_valid,
    input logic [VICTIM_IDX_W-1:0] snoop_inv_index,
    input logic snoop_read_valid,
    input logic [VICTIM_IDX_W-1:0] snoop_read_index,
    input logic send_taken,
    input logic wb_ready,
    input logic ack_valid,
    input logic [VICTIM_IDX_W-1:0] ack_index,
    input logic [VICTIMS_PER_BANK-1:0] list_nonempty,
    input logic reentry_busy,
    input owner_t reentry_origin,
    input logic [FILLS-1:0] fill_draining,
    input logic [FILLS-1:0][LINE_BITS-1:0] fill_lines,
    input logic fill_drain_start,
    input logic alloc_s3_clean,
    input logic alloc_s3_op,
    input op_src_e alloc_s3_source,
    input logic alloc_s6_device,
    input logic alloc_s3_device,
    input logic write_ready,
    input logic write_done,
    input logic [VICTIM_IDX_W-1:0] write_done_victim
);

  logic alloc_s6_available;
  logic [VICTIM_IDX_W-1:0] alloc_s6_index;
  logic alloc_s3_available;
  logic [VICTIM_IDX_W-1:0] alloc_s3_index;
  logic [LINE_W-1:0] snoop_read_data;
  logic send_valid;
  logic [VICTIM_IDX_W-1:0] send_index;
  logic [LINE_ADDR_W-1:0] send_line;
  logic wb_valid;
  d2h_data_t wb_beat;
  logic [VICTIMS_PER_BANK-1:0] entry_valid;
  logic [VICTIMS_PER_BANK-1:0][LINE_ADDR_W-1:0] entry_line;
  logic [VICTIMS_PER_BANK-1:0] entry_draining;
  logic [VICTIMS_PER_BANK-1:0] entry_snooped;
  logic [VICTIMS_PER_BANK-1:0] entry_poison;
  logic entry_released;
  logic [VICTIMS_PER_BANK-1:0] entry_acked;
  logic [VICTIMS_PER_BANK-1:0] entry_unacked;
  logic send_clean;
  logic op_done_valid;
  op_done_t op_done;
  logic write_valid;
  logic [LINE_ADDR_W-1:0] write_line;
  logic [VICTIM_IDX_W-1:0] write_victim;
  logic write_beat;
  logic write_poison;
  logic [BEAT_W-1:0] write_data;
  logic cancel_valid;
  logic [VICTIM_IDX_W-1:0] cancel_victim;
  logic write_sent;
  logic [VICTIMS_PER_BANK-1:0] entry_device;
  logic [FILLS-1:0][LINE_ADDR_W-1:0] fill_lines_wide;
  logic reset_seen = 1'b0;

  for (genvar f = 0; f < FILLS; f++) begin : g_fill
    assign fill_lines_wide[f] = LINE_ADDR_W'(fill_lines[f]);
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
  sea_victim_buf #(
      .BANK_INDEX(0),
      .FILLS     (FILLS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_victim (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_s6_valid      (alloc_s6_valid),
      .alloc_s6_line       (LINE_ADDR_W'(alloc_s6_line)),
      .alloc_s6_available  (alloc_s6_available),
      .alloc_s6_index      (alloc_s6_index),
      .alloc_s3_valid      (alloc_s3_valid),
      .alloc_s3_reuse      (alloc_s3_reuse),
      .alloc_s3_reuse_index(alloc_s3_reuse_index),
      .alloc_s3_line       (LINE_ADDR_W'(alloc_s3_line)),
      .alloc_s3_available  (alloc_s3_available),
      .alloc_s3_index      (alloc_s3_index),
      .data_valid          (data_valid),
      .data_index          (data_index),
      .data_line           ('0),
      .data_poison         (data_poison),
      .snoop_inv_valid     (snoop_inv_valid),
      .snoop_inv_index     (snoop_inv_index),
      .snoop_read_valid    (snoop_read_valid),
      .snoop_read_index    (snoop_read_index),
      .snoop_read_data     (snoop_read_data),
      .send_valid          (send_valid),
      .send_index          (send_index),
      .send_line           (send_line),
      .send_taken          (send_taken),
      .wb_valid            (wb_valid),
      .wb_ready            (wb_ready),
      .wb_beat             (wb_beat),
      .ack_valid           (ack_valid),
      .ack_index           (ack_index),
      .list_nonempty       (list_nonempty),
      .reentry_busy        (reentry_busy),
      .reentry_origin      (reentry_origin),
      .fill_draining       (fill_draining),
      .fill_lines          (fill_lines_wide),
      .fill_drain_start    (fill_drain_start),
      .entry_valid         (entry_valid),
      .entry_line          (entry_line),
      .entry_draining      (entry_draining),
      .entry_snooped       (entry_snooped),
      .entry_poison        (entry_poison),
      .entry_released      (entry_released),
      .entry_acked         (entry_acked),
      .entry_unacked       (entry_unacked),
      .alloc_s3_clean      (alloc_s3_clean),
      .alloc_s3_op         (alloc_s3_op),
      .alloc_s3_source     (alloc_s3_source),
      .send_clean          (send_clean),
      .op_done_valid       (op_done_valid),
      .op_done             (op_done),
      .alloc_s6_device     (alloc_s6_device),
      .alloc_s3_device     (alloc_s3_device),
      .write_valid         (write_valid),
      .write_ready         (write_ready),
      .write_line          (write_line),
      .write_victim        (write_victim),
      .write_beat          (write_beat),
      .write_poison        (write_poison),
      .write_data          (write_data),
      .cancel_valid        (cancel_valid),
      .cancel_victim       (cancel_victim),
      .write_done          (write_done),
      .write_done_victim   (write_done_victim),
      .write_sent          (write_sent),
      .entry_device        (entry_device)
  );

  bind sea_victim_buf sea_victim_formal_checker #(
      .DEVICE_MEM   (DEVICE_MEM),
      .ASSUME_INPUTS(1'b1)
  ) u_formal_checker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_s6_valid      (alloc_s6_valid),
      .alloc_s6_line       (alloc_s6_line),
      .alloc_s6_available  (alloc_s6_available),
      .alloc_s6_index      (alloc_s6_index),
      .alloc_s3_valid      (alloc_s3_valid),
      .alloc_s3_reuse      (alloc_s3_reuse),
      .alloc_s3_reuse_index(alloc_s3_reuse_index),
      .alloc_s3_line       (alloc_s3_line),
      .alloc_s3_available  (alloc_s3_available),
      .alloc_s3_index      (alloc_s3_index),
      .entry_valid         (entry_valid),
      .entry_line          (entry_line),
      .entry_draining      (entry_draining),
      .entry_acked         (entry_acked),
      .list_nonempty       (list_nonempty),
      .ack_valid           (ack_valid),
      .ack_index           (ack_index),
      .write_done          (write_done),
      .write_done_victim   (write_done_victim)
  );

endmodule
