module sea_wait_buf_formal
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned WAITS  = 4,
    parameter int unsigned OWNERS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                                        alloc_valid,
    input bank_req_t                                   alloc_req,
    input logic                                        read_pipe,
    input logic      [ WAIT_IDX_W-1:0]                 read_index,
    input logic                                        header_read_enable,
    input logic      [ WAIT_IDX_W-1:0]                 header_read_index,
    input logic                                        free_a_valid,
    input logic      [ WAIT_IDX_W-1:0]                 free_a_index,
    input logic                                        free_b_valid,
    input logic      [ WAIT_IDX_W-1:0]                 free_b_index,
    input logic                                        retried_valid,
    input logic      [ WAIT_IDX_W-1:0]                 retried_index,
    input logic                                        append_valid,
    input logic      [   FILL_IDX_W:0]                 append_owner,
    input logic      [ WAIT_IDX_W-1:0]                 append_index,
    input logic                                        splice_valid,
    input logic      [   FILL_IDX_W:0]                 splice_owner,
    input logic                                        front_valid,
    input logic      [   FILL_IDX_W:0]                 front_owner,
    input logic      [ WAIT_IDX_W-1:0]                 front_index,
    input logic      [   FILL_IDX_W:0]                 peek_a_owner,
    input logic      [   FILL_IDX_W:0]                 peek_a_next_owner,
    input logic                                        pop_a,
    input logic      [   FILL_IDX_W:0]                 peek_b_owner,
    input logic                                        pop_b,
    input logic      [            2:0]                 ring_front_count,
    input logic      [            4:0][WAIT_IDX_W-1:0] ring_front_items,
    input logic      [            2:0]                 ring_tail_count,
    input logic      [            3:0][WAIT_IDX_W-1:0] ring_tail_items,
    input logic      [ WAIT_IDX_W-1:0]                 issue_index,
    input logic                                        ring_pop,
    input logic      [LINE_ADDR_W-1:0]                 check_line
);

  logic                               alloc_available;
  logic         [     WAIT_IDX_W-1:0] alloc_index;
  wait_data_t                         read_data;
  wait_header_t                       header_read_data;
  logic                               peek_a_valid;
  logic         [     WAIT_IDX_W-1:0] peek_a_index;
  pipe_req_t                          peek_a_req;
  logic                               peek_a_req_valid;
  logic                               peek_a_data_valid;
  logic                               peek_b_valid;
  logic         [     WAIT_IDX_W-1:0] peek_b_index;
  logic         [         OWNERS-1:0] owner_nonempty;
  logic                               ring_valid;
  logic         [     WAIT_IDX_W-1:0] ring_head_index;
  pipe_req_t                          issue_req;
  logic                               issue_retried;
  logic                               check_ring_match;
  logic         [$clog2(WAITS+1)-1:0] free_count;
  logic                               reset_seen = 1'b0;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  starts_in_reset :
  assume property (@(posedge clk) reset_seen || !rst_n);

  sea_wait_buf #(
      .WAITS (WAITS),
      .OWNERS(OWNERS)
  ) u_wait (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (alloc_valid),
      .alloc_req         (alloc_req),
      .alloc_available   (alloc_available),
      .alloc_index       (alloc_index),
      .read_pipe         (read_pipe),
      .read_index        (read_index),
      .read_data         (read_data),
      .header_read_enable(header_read_enable),
      .header_read_index (header_read_index),
      .header_read_data  (header_read_data),
      .free_a_valid      (free_a_valid),
      .free_a_index      (free_a_index),
      .free_b_valid      (free_b_valid),
      .free_b_index      (free_b_index),
      .retried_valid     (retried_valid),
      .retried_index     (retried_index),
      .append_valid      (append_valid),
      .append_owner      (append_owner),
      .append_index      (append_index),
      .splice_valid      (splice_valid),
      .splice_owner      (splice_owner),
      .front_valid       (front_valid),
      .front_owner       (front_owner),
      .front_index       (front_index),
      .peek_a_owner      (peek_a_owner),
      .peek_a_next_owner (peek_a_next_owner),
      .peek_a_valid      (peek_a_valid),
      .peek_a_index      (peek_a_index),
      .peek_a_req        (peek_a_req),
      .peek_a_req_valid  (peek_a_req_valid),
      .peek_a_data_valid (peek_a_data_valid),
      .pop_a             (pop_a),
      .peek_b_owner      (peek_b_owner),
      .peek_b_valid      (peek_b_valid),
      .peek_b_index      (peek_b_index),
      .pop_b             (pop_b),
      .owner_nonempty    (owner_nonempty),
      .ring_front_count  (ring_front_count),
      .ring_front_items  (ring_front_items),
      .ring_tail_count   (ring_tail_count),
      .ring_tail_items   (ring_tail_items),
      .ring_valid        (ring_valid),
      .ring_head_index   (ring_head_index),
      .issue_index       (issue_index),
      .issue_req         (issue_req),
      .issue_retried     (issue_retried),
      .ring_pop          (ring_pop),
      .check_line        (check_line),
      .check_ring_match  (check_ring_match),
      .free_count        (free_count)
  );

  bind sea_wait_buf sea_wait_buf_formal_checker #(
      .WAITS        (WAITS),
      .OWNERS       (OWNERS),
      .ASSUME_INPUTS(1'b1)
  ) u_formal_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid    (alloc_valid),
      .alloc_available(alloc_available),
      .alloc_index    (alloc_index),
      .free_a_valid   (free_a_valid),
      .free_a_index   (free_a_index),
      .free_b_valid   (free_b_valid),
      .free_b_index   (free_b_index),
      .free_count     (free_count),
      .append_valid   (append_valid),
      .append_owner   (append_owner),
      .append_index   (append_index),
      .splice_valid   (splice_valid),
      .splice_owner   (splice_owner),
      .front_valid    (front_valid),
      .front_owner    (front_owner),
      .front_index    (front_index),
      .peek_a_owner   (peek_a_owner),
      .peek_a_valid   (peek_a_valid),
      .peek_a_index   (peek_a_index),
      .pop_a          (pop_a),
      .peek_b_owner   (peek_b_owner),
      .peek_b_valid   (peek_b_valid),
      .peek_b_index   (peek_b_index),
      .pop_b          (pop_b)
  );

endmodule
