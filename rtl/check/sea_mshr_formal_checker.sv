module sea_mshr_formal_checker
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned ENTRIES       = 8,
    parameter  int unsigned FILLS         = 10,
    // inputs are assumed in a proof and asserted in simulation
    parameter  bit          ASSUME_INPUTS = 1'b0,
    localparam int unsigned COUNT_W       = $clog2(ENTRIES + 1),
    localparam int unsigned FILL_W        = $clog2(FILLS),
    localparam int unsigned INDEX_W       = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                  alloc_valid,
    input logic [FILL_IDX_W-1:0] alloc_fill,
    input logic                  alloc_available,

    input logic [ENTRIES-1:0]                 entry_valid,
    input logic [ENTRIES-1:0]                 entry_granted,
    input logic [ENTRIES-1:0][FILL_IDX_W-1:0] entry_fill,

    input logic                  grant_valid,
    input logic [FILL_IDX_W-1:0] grant_fill,
    input logic                  retry_valid,
    input logic [FILL_IDX_W-1:0] retry_fill,
    input logic                  done_valid,
    input logic [     FILLS-1:0] done_fills,

    // d build: device memory reads and their beats
    input logic                  read_valid,
    input logic                  read_ready,
    input logic [MSHR_IDX_W-1:0] read_mshr,
    input logic                  read_beat_valid,
    input logic                  read_beat_ready,
    input logic                  read_beat_index,
    input logic [MSHR_IDX_W-1:0] read_beat_mshr
);

  logic [COUNT_W-1:0]      used_q;
  logic [COUNT_W-1:0]      valid_count;
  logic [COUNT_W-1:0]      done_count;
  logic [COUNT_W-1:0]      done_count_q;
  logic                    picked_q;
  logic                    alloc_q;
  logic [ FILL_W-1:0]      alloc_fill_q;
  logic [ENTRIES-1:0]      valid_before_q;
  logic [  FILLS-1:0]      owned;
  logic [  FILLS-1:0]      owned_granted;
  logic                    fills_distinct;
  logic [ENTRIES-1:0]      new_entry;
  logic [ENTRIES-1:0]      read_open_q;
  logic [ENTRIES-1:0][1:0] read_beats_q;
  logic [INDEX_W-1:0]      beat_entry;

  always_comb begin
    valid_count = '0;
    owned = '0;
    owned_granted = '0;
    fills_distinct = 1'b1;
    for (int m = 0; m < ENTRIES; m++) begin
      valid_count += COUNT_W'(entry_valid[m]);
      if (entry_valid[m]) begin
        if (owned[entry_fill[m][FILL_W-1:0]]) fills_distinct = 1'b0;
        owned[entry_fill[m][FILL_W-1:0]] = 1'b1;
        owned_granted[entry_fill[m][FILL_W-1:0]] = entry_granted[m];
      end
    end
    done_count = '0;
    for (int f = 0; f < FILLS; f++) done_count += COUNT_W'(done_fills[f]);
    for (int m = 0; m < ENTRIES; m++) begin
      new_entry[m] = entry_valid[m] && !valid_before_q[m]
                  && entry_fill[m][FILL_W-1:0] == alloc_fill_q;
    end
  end

  // entries in use: one more per allocation, one less per completed request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q       <= '0;
      alloc_q      <= 1'b0;
      done_count_q <= '0;
      picked_q     <= 1'b0;
    end else begin
      used_q       <= used_q + COUNT_W'(alloc_valid) - done_count;
      alloc_q      <= alloc_valid;
      done_count_q <= done_count;
      picked_q     <= 1'b1;
    end
  end

  // device memory reads out, and the beats each has brought
  assign beat_entry = read_beat_mshr[INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open_q  <= '0;
      read_beats_q <= '0;
    end else begin
      if (read_valid && read_ready) begin
        read_open_q[read_mshr[INDEX_W-1:0]]  <= 1'b1;
        read_beats_q[read_mshr[INDEX_W-1:0]] <= '0;
      end
      if (read_beat_valid && read_beat_ready) begin
        read_beats_q[beat_entry][read_beat_index] <= 1'b1;
        if (read_beats_q[beat_entry][!read_beat_index]) read_open_q[beat_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    alloc_fill_q   <= alloc_fill[FILL_W-1:0];
    valid_before_q <= entry_valid;
  end

  // every entry is free or in use, and a free one is offered while one other than the one
  // allocated was free in the cycle before, as the pick is made a cycle ahead
  mshr_entries_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_count == used_q
      && (!picked_q || alloc_available
          == ((COUNT_W + 1)'(used_q) + (COUNT_W + 1)'(done_count_q) < (COUNT_W + 1)'(ENTRIES))));

  // an allocation takes an entry that was free, for the new fill entry
  mshr_alloc_of_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_q || (new_entry != '0 && (new_entry & (new_entry - 1'b1)) == '0));

  // each live entry has its own fill entry
  mshr_fills_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) fills_distinct);

  // grants, retries and completions name live entries, and a completion follows its grant
  mshr_answer_of_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!grant_valid || owned[grant_fill[FILL_W-1:0]])
      && (!retry_valid || owned[retry_fill[FILL_W-1:0]]));

  mshr_done_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid == (done_fills != '0)
      && (done_fills & ~(owned & (owned_granted
                                  | (grant_valid ? FILLS'(1) << grant_fill[FILL_W-1:0] : '0))))
      == '0);

  // allocation contract of the bank, and device memory beats only for reads out
  if (ASSUME_INPUTS) begin : g_assume
    mshr_beat_of_open_read :
    assume property (@(posedge clk) disable iff (!rst_n)
        !read_beat_valid || (32'(read_beat_mshr) < ENTRIES && read_open_q[beat_entry]
                             && !read_beats_q[beat_entry][read_beat_index]));

    mshr_alloc_when_available :
    assume property (@(posedge clk) disable iff (!rst_n) !alloc_valid || alloc_available);

    mshr_alloc_of_unowned_fill :
    assume property (@(posedge clk) disable iff (!rst_n)
        !alloc_valid || (32'(alloc_fill) < FILLS && !owned[alloc_fill[FILL_W-1:0]]));
  end else begin : g_assert
    mshr_beat_of_open_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        !read_beat_valid || (32'(read_beat_mshr) < ENTRIES && read_open_q[beat_entry]
                             && !read_beats_q[beat_entry][read_beat_index]));

    mshr_alloc_when_available :
    assert property (@(posedge clk) disable iff (!rst_n) !alloc_valid || alloc_available);

    mshr_alloc_of_unowned_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        !alloc_valid || (32'(alloc_fill) < FILLS && !owned[alloc_fill[FILL_W-1:0]]));
  end

endmodule
