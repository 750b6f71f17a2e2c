module sea_victim_formal_checker
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  bit          DEVICE_MEM    = 1'b0,
    // inputs are assumed in a proof and asserted in simulation
    parameter  bit          ASSUME_INPUTS = 1'b0,
    localparam int unsigned V             = VICTIMS_PER_BANK
) (
    input logic clk,
    input logic rst_n,

    input logic                    alloc_s6_valid,
    input logic [ LINE_ADDR_W-1:0] alloc_s6_line,
    input logic                    alloc_s6_available,
    input logic [VICTIM_IDX_W-1:0] alloc_s6_index,
    input logic                    alloc_s3_valid,
    input logic                    alloc_s3_reuse,
    input logic [VICTIM_IDX_W-1:0] alloc_s3_reuse_index,
    input logic [ LINE_ADDR_W-1:0] alloc_s3_line,
    input logic                    alloc_s3_available,
    input logic [VICTIM_IDX_W-1:0] alloc_s3_index,

    input logic [V-1:0]                  entry_valid,
    input logic [V-1:0][LINE_ADDR_W-1:0] entry_line,
    input logic [V-1:0]                  entry_draining,
    input logic [V-1:0]                  entry_acked,
    input logic [V-1:0]                  list_nonempty,

    input logic                    ack_valid,
    input logic [VICTIM_IDX_W-1:0] ack_index,
    input logic                    write_done,
    input logic [VICTIM_IDX_W-1:0] write_done_victim
);

  logic [V-1:0] valid_q;
  logic [V-1:0] acked_q;
  logic [V-1:0] drain_empty_q;
  logic [V-1:0] alloc_q;
  logic [V-1:0] answer_q;
  logic [V-1:0] s6_bit;
  logic [V-1:0] s3_bit;
  logic [V-1:0] answer_bit;
  logic [V-1:0] open_entries;
  logic [V-1:0] s6_same_line;
  logic [V-1:0] s3_same_line;
  logic         lines_distinct;

  assign s6_bit = alloc_s6_valid ? V'(1) << alloc_s6_index : '0;
  assign s3_bit = alloc_s3_valid ? V'(1) << (alloc_s3_reuse ? alloc_s3_reuse_index
                                                            : alloc_s3_index) : '0;
  assign answer_bit = (ack_valid ? V'(1) << ack_index : '0)
                    | ((DEVICE_MEM && write_done) ? V'(1) << write_done_victim : '0);
  assign open_entries = entry_valid & ~entry_acked;

  always_comb begin
    lines_distinct = 1'b1;
    for (int v = 0; v < V; v++) begin
      s6_same_line[v] = open_entries[v] && entry_line[v] == alloc_s6_line;
      s3_same_line[v] = open_entries[v] && entry_line[v] == alloc_s3_line;
      for (int w = v + 1; w < V; w++) begin
        if (open_entries[v] && open_entries[w] && entry_line[v] == entry_line[w]) begin
          lines_distinct = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q       <= '0;
      acked_q       <= '0;
      drain_empty_q <= '0;
      alloc_q       <= '0;
      answer_q      <= '0;
    end else begin
      valid_q       <= entry_valid;
      acked_q       <= entry_acked;
      drain_empty_q <= entry_draining & ~list_nonempty;
      alloc_q       <= s6_bit | s3_bit;
      answer_q      <= answer_bit;
    end
  end

  // the free entries offered are free and differ, and one is offered while any is
  victim_alloc_of_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_s6_available == (entry_valid != '1)
      && (!alloc_s6_available || !entry_valid[alloc_s6_index])
      && (!alloc_s3_available
          || (!entry_valid[alloc_s3_index]
              && !(alloc_s6_valid && alloc_s3_index == alloc_s6_index))));

  // an entry comes only by allocation, is acknowledged only by its own answer, and leaves
  // only once acknowledged and drained with an empty list
  victim_entry_by_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_valid & ~valid_q & ~alloc_q) == '0);

  victim_acked_by_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_acked & ~acked_q & ~answer_q) == '0 && (entry_acked & alloc_q) == '0);

  victim_entry_kept_until_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_q & ~entry_valid & ~drain_empty_q) == '0 && (entry_draining & ~entry_acked) == '0);

  // one entry per line awaiting its answer
  victim_one_open_entry_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) lines_distinct);

  // allocation and answer contract of the bank, its mshr slice and the device memory path
  if (ASSUME_INPUTS) begin : g_assume
    victim_alloc_when_available :
    assume property (@(posedge clk) disable iff (!rst_n)
        (!alloc_s6_valid || (alloc_s6_available && s6_same_line == '0))
        && (!alloc_s3_valid || (s3_same_line == '0
                                && !(alloc_s6_valid && alloc_s6_line == alloc_s3_line)
                                && (alloc_s3_reuse ? entry_draining[alloc_s3_reuse_index]
                                    : alloc_s3_available))));

    victim_answer_of_open_entry :
    assume property (@(posedge clk) disable iff (!rst_n)
        (answer_bit & ~open_entries) == '0 && (answer_bit & s6_bit) == '0
        && !(ack_valid && DEVICE_MEM && write_done && ack_index == write_done_victim));
  end else begin : g_assert
    victim_alloc_when_available :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!alloc_s6_valid || (alloc_s6_available && s6_same_line == '0))
        && (!alloc_s3_valid || (s3_same_line == '0
                                && !(alloc_s6_valid && alloc_s6_line == alloc_s3_line)
                                && (alloc_s3_reuse ? entry_draining[alloc_s3_reuse_index]
                                    : alloc_s3_available))));

    victim_answer_of_open_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        (answer_bit & ~open_entries) == '0 && (answer_bit & s6_bit) == '0
        && !(ack_valid && DEVICE_MEM && write_done && ack_index == write_done_victim));
  end

endmodule
