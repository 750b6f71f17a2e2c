module sea_fill_formal_checker
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned FILLS         = 10,
    // inputs are assumed in a proof and asserted in simulation
    parameter  bit          ASSUME_INPUTS = 1'b0,
    localparam int unsigned INDEX_W       = $clog2(FILLS)
) (
    input logic clk,
    input logic rst_n,

    input logic                   alloc_valid,
    input logic [ FILL_IDX_W-1:0] alloc_target,
    input logic [LINE_ADDR_W-1:0] alloc_line,
    input logic                   alloc_available,
    input logic [ FILL_IDX_W-1:0] alloc_index,

    input logic [FILLS-1:0]                  entry_valid,
    input logic [FILLS-1:0][LINE_ADDR_W-1:0] entry_line,
    input logic [FILLS-1:0]                  entry_draining,
    input logic [FILLS-1:0]                  entry_settled,
    input logic [FILLS-1:0]                  entry_parked,
    input logic [FILLS-1:0]                  list_nonempty,

    input logic                  grant_valid,
    input logic [FILL_IDX_W-1:0] grant_fill,
    input logic                  beat_valid,
    input logic [FILL_IDX_W-1:0] beat_fill,
    input logic [     FILLS-1:0] done_fills,
    input logic                  retry_valid,
    input logic [FILL_IDX_W-1:0] retry_fill,
    input logic                  install_valid,
    input logic                  install_grant,
    input logic                  park_valid,
    input logic [FILL_IDX_W-1:0] park_index,
    input logic                  release_valid,
    input logic                  release_take
);

  logic [FILLS-1:0] valid_q;
  logic [FILLS-1:0] drain_empty_q;
  logic [FILLS-1:0] alloc_bit;
  logic [FILLS-1:0] alloc_q;
  logic [FILLS-1:0] park_bit;
  logic [FILLS-1:0] retry_bit;
  logic [FILLS-1:0] grant_bit;
  logic [FILLS-1:0] beat_bit;
  logic [FILLS-1:0] open_q;
  logic [FILLS-1:0] granted_q;
  logic [FILLS-1:0] retried_q;
  logic [FILLS-1:0] same_line;
  logic             lines_distinct;
  logic [FILLS-1:0] open_entries;
  logic [FILLS-1:0] pick_free_q;
  logic             picked_q;

  assign alloc_bit = alloc_valid ? FILLS'(1) << alloc_target[INDEX_W-1:0] : '0;
  assign park_bit = park_valid ? FILLS'(1) << park_index[INDEX_W-1:0] : '0;
  assign retry_bit = retry_valid ? FILLS'(1) << retry_fill[INDEX_W-1:0] : '0;
  assign grant_bit = grant_valid ? FILLS'(1) << grant_fill[INDEX_W-1:0] : '0;
  assign beat_bit = beat_valid ? FILLS'(1) << beat_fill[INDEX_W-1:0] : '0;

  // entries that have not installed their line
  assign open_entries = entry_valid & ~entry_settled;

  always_comb begin
    lines_distinct = 1'b1;
    for (int f = 0; f < FILLS; f++) begin
      same_line[f] = open_entries[f] && entry_line[f] == alloc_line;
      for (int g = f + 1; g < FILLS; g++) begin
        if (open_entries[f] && open_entries[g] && entry_line[f] == entry_line[g]) begin
          lines_distinct = 1'b0;
        end
      end
    end
  end

  // previous cycle's entries, and parked snoops whose mshr has had a retry since they parked
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q       <= '0;
      drain_empty_q <= '0;
      alloc_q       <= '0;
      retried_q     <= '0;
      open_q        <= '0;
      granted_q     <= '0;
      pick_free_q   <= '0;
      picked_q      <= 1'b0;
    end else begin
      open_q <= (open_q & ~done_fills) | alloc_bit;
      granted_q <= (granted_q & ~done_fills & ~alloc_bit) | grant_bit;
      valid_q <= entry_valid;
      drain_empty_q <= entry_draining & ~list_nonempty;
      alloc_q <= alloc_bit;
      pick_free_q <= ~entry_valid & ~(alloc_bit & (FILLS'(1) << alloc_index[INDEX_W-1:0]));
      picked_q <= 1'b1;
      retried_q <= (retried_q & ~park_bit & ~alloc_bit) | (retry_bit & (entry_parked | park_bit));
    end
  end

  // the free entry offered is free, and it is chosen a cycle ahead, so one is offered while an
  // entry other than the one allocated was free in the cycle before
  fill_alloc_of_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!picked_q || alloc_available == (pick_free_q != '0))
      && (!alloc_available || !entry_valid[alloc_index[INDEX_W-1:0]]));

  // an entry comes only by allocation, and leaves only once drained with an empty list
  fill_entry_by_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_valid & ~valid_q & ~alloc_q) == '0);

  fill_entry_kept_until_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_q & ~entry_valid & ~drain_empty_q) == '0);

  // one entry per line still to install
  fill_one_entry_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) lines_distinct);

  // a parked snoop is held only while its entry has not installed, and once its mshr has a
  // retry it is offered back to the pipeline until taken
  fill_parked_before_install :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_parked & ~(entry_valid & ~entry_settled)) == '0);

  fill_parked_released_after_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_parked & retried_q) == '0 || release_valid);

  // allocation, answer and park contract of the bank and its mshr slice; a new entry is the one
  // offered, and a draining entry that an op names does not free under it
  if (ASSUME_INPUTS) begin : g_assume
    fill_alloc_of_free_or_own_entry :
    assume property (@(posedge clk) disable iff (!rst_n)
        !alloc_valid || (32'(alloc_target) < FILLS
                         && ((alloc_available && alloc_target == alloc_index)
                             || (entry_valid[alloc_target[INDEX_W-1:0]]
                                 && entry_draining[alloc_target[INDEX_W-1:0]]))));

    fill_alloc_of_new_line :
    assume property (@(posedge clk) disable iff (!rst_n)
        !alloc_valid || (same_line & ~alloc_bit) == '0);

    // s3 holds a snoop in the cycle an install is granted, whichever entry installs
    fill_park_in_unsettled_entry :
    assume property (@(posedge clk) disable iff (!rst_n)
        !park_valid || (32'(park_index) < FILLS && entry_valid[park_index[INDEX_W-1:0]]
                        && !entry_settled[park_index[INDEX_W-1:0]]
                        && !(alloc_valid && alloc_target == park_index)
                        && !install_grant));

    fill_retry_of_live_entry :
    assume property (@(posedge clk) disable iff (!rst_n)
        !retry_valid || (32'(retry_fill) < FILLS && entry_valid[retry_fill[INDEX_W-1:0]]
                         && !entry_settled[retry_fill[INDEX_W-1:0]]));

    fill_release_taken_when_offered :
    assume property (@(posedge clk) disable iff (!rst_n) !release_take || release_valid);

    fill_answer_of_open_entry :
    assume property (@(posedge clk) disable iff (!rst_n)
        ((grant_bit | beat_bit | retry_bit | done_fills) & ~open_q) == '0
        && (done_fills & ~(granted_q | grant_bit)) == '0 && (grant_bit & granted_q) == '0
        && (retry_bit & (granted_q | grant_bit)) == '0);

    fill_install_granted_when_offered :
    assume property (@(posedge clk) disable iff (!rst_n) !install_grant || install_valid);
  end else begin : g_assert
    fill_alloc_of_free_or_own_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        !alloc_valid || (32'(alloc_target) < FILLS
                         && ((alloc_available && alloc_target == alloc_index)
                             || (entry_valid[alloc_target[INDEX_W-1:0]]
                                 && entry_draining[alloc_target[INDEX_W-1:0]]))));

    fill_alloc_of_new_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        !alloc_valid || (same_line & ~alloc_bit) == '0);

    fill_park_in_unsettled_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        !park_valid || (32'(park_index) < FILLS && entry_valid[park_index[INDEX_W-1:0]]
                        && !entry_settled[park_index[INDEX_W-1:0]]
                        && !(alloc_valid && alloc_target == park_index)
                        && !install_grant));

    fill_retry_of_live_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        !retry_valid || (32'(retry_fill) < FILLS && entry_valid[retry_fill[INDEX_W-1:0]]
                         && !entry_settled[retry_fill[INDEX_W-1:0]]));

    fill_release_taken_when_offered :
    assert property (@(posedge clk) disable iff (!rst_n) !release_take || release_valid);

    fill_answer_of_open_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((grant_bit | beat_bit | retry_bit | done_fills) & ~open_q) == '0
        && (done_fills & ~(granted_q | grant_bit)) == '0 && (grant_bit & granted_q) == '0
        && (retry_bit & (granted_q | grant_bit)) == '0);

    fill_install_granted_when_offered :
    assert property (@(posedge clk) disable iff (!rst_n) !install_grant || install_valid);
  end

endmodule
