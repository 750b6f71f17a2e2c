module sea_wait_buf_formal_checker
  import sea_bank_pkg::*;
#(
    parameter  int unsigned WAITS         = 16,
    parameter  int unsigned OWNERS        = 16,
    // inputs are assumed in a proof and asserted in simulation
    parameter  bit          ASSUME_INPUTS = 1'b0,
    localparam int unsigned IDX_W         = $clog2(WAITS),
    localparam int unsigned OWN_W         = $clog2(OWNERS),
    localparam int unsigned COUNT_W       = $clog2(WAITS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                  alloc_valid,
    input logic                  alloc_available,
    input logic [WAIT_IDX_W-1:0] alloc_index,
    input logic                  free_a_valid,
    input logic [WAIT_IDX_W-1:0] free_a_index,
    input logic                  free_b_valid,
    input logic [WAIT_IDX_W-1:0] free_b_index,
    input logic [   COUNT_W-1:0] free_count,

    input logic                  append_valid,
    input logic [  FILL_IDX_W:0] append_owner,
    input logic [WAIT_IDX_W-1:0] append_index,
    input logic                  splice_valid,
    input logic [  FILL_IDX_W:0] splice_owner,
    input logic                  front_valid,
    input logic [  FILL_IDX_W:0] front_owner,
    input logic [WAIT_IDX_W-1:0] front_index,

    input logic [  FILL_IDX_W:0] peek_a_owner,
    input logic                  peek_a_valid,
    input logic [WAIT_IDX_W-1:0] peek_a_index,
    input logic                  pop_a,
    input logic [  FILL_IDX_W:0] peek_b_owner,
    input logic                  peek_b_valid,
    input logic [WAIT_IDX_W-1:0] peek_b_index,
    input logic                  pop_b
);

  logic [  WAITS-1:0]            live;
  logic [  WAITS-1:0]            listed;
  logic [  WAITS-1:0][OWN_W-1:0] owner_of;
  logic [  WAITS-1:0][WAITS-1:0] ahead;
  logic [  WAITS-1:0]            popped;
  logic [  WAITS-1:0]            kept;
  logic [  WAITS-1:0]            in_append;
  logic [  WAITS-1:0]            in_front;
  logic [  WAITS-1:0]            in_splice;
  logic [  WAITS-1:0]            front_bit;
  logic [  WAITS-1:0]            append_bit;
  logic [COUNT_W-1:0]            used;
  logic [  IDX_W-1:0]            head_a;
  logic [  IDX_W-1:0]            head_b;
  logic [  OWN_W-1:0]            owner_a;
  logic [  OWN_W-1:0]            owner_b;
  logic [  OWN_W-1:0]            owner_append;
  logic [  OWN_W-1:0]            owner_front;
  logic [  OWN_W-1:0]            owner_splice;
  logic                          pop_a_now;
  logic                          pop_b_now;

  assign head_a = peek_a_index[IDX_W-1:0];
  assign head_b = peek_b_index[IDX_W-1:0];
  assign owner_a = peek_a_owner[OWN_W-1:0];
  assign owner_b = peek_b_owner[OWN_W-1:0];
  assign owner_append = append_owner[OWN_W-1:0];
  assign owner_front = front_owner[OWN_W-1:0];
  assign owner_splice = splice_owner[OWN_W-1:0];
  assign pop_a_now = pop_a && peek_a_valid;
  assign pop_b_now = pop_b && peek_b_valid;
  assign front_bit = front_valid ? WAITS'(1) << front_index[IDX_W-1:0] : '0;
  assign append_bit = append_valid ? WAITS'(1) << append_index[IDX_W-1:0] : '0;

  // list members after this cycle's pops, by owner
  always_comb begin
    popped = '0;
    if (pop_a_now) popped[head_a] = 1'b1;
    if (pop_b_now) popped[head_b] = 1'b1;
    kept = listed & ~popped;
    for (int w = 0; w < WAITS; w++) begin
      in_front[w]  = kept[w] && owner_of[w] == owner_front;
      in_append[w] = kept[w] && owner_of[w] == owner_append;
      in_splice[w] = kept[w] && owner_of[w] == owner_splice;
    end
  end

  always_comb begin
    used = '0;
    for (int w = 0; w < WAITS; w++) begin
      used += COUNT_W'(live[w]);
    end
  end

  // entries in use, and the members of each list with the entries ahead of them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live   <= '0;
      listed <= '0;
    end else begin
      if (free_a_valid) live[free_a_index[IDX_W-1:0]] <= 1'b0;
      if (free_b_valid) live[free_b_index[IDX_W-1:0]] <= 1'b0;
      if (alloc_valid) live[alloc_index[IDX_W-1:0]] <= 1'b1;
      listed <= kept | front_bit | append_bit;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WAITS; w++) begin
      if (front_bit[w]) begin
        ahead[w]    <= '0;
        owner_of[w] <= owner_front;
      end else if (append_bit[w]) begin
        ahead[w] <= (in_append | ((front_valid && owner_front == owner_append) ? front_bit : '0))
                  & ~append_bit;
        owner_of[w] <= owner_append;
      end else if (splice_valid && append_valid && in_splice[w]) begin
        ahead[w] <= (ahead[w] & ~popped) | in_append | append_bit
                  | ((front_valid && owner_front == owner_append) ? front_bit : '0);
        owner_of[w] <= owner_append;
      end else begin
        ahead[w] <= (ahead[w] & ~popped) | ((in_front[w] && front_valid) ? front_bit : '0);
      end
    end
  end

  // every entry is free or in use
  entries_counted :
  assert property (@(posedge clk) disable iff (!rst_n) free_count + used == COUNT_W'(WAITS));

  alloc_of_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_valid || !live[alloc_index[IDX_W-1:0]]);

  // a list gives its entries in arrival order, fronts first, and loses none
  head_a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !peek_a_valid || (listed[head_a] && owner_of[head_a] == owner_a && ahead[head_a] == '0));

  head_b_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !peek_b_valid || (listed[head_b] && owner_of[head_b] == owner_b && ahead[head_b] == '0));

  list_a_kept :
  assert property (@(posedge clk) disable iff (!rst_n) peek_a_valid == ((listed & owned_by(
      owner_of, owner_a
  )) != '0));

  list_b_kept :
  assert property (@(posedge clk) disable iff (!rst_n) peek_b_valid == ((listed & owned_by(
      owner_of, owner_b
  )) != '0));

  function automatic logic [WAITS-1:0] owned_by(logic [WAITS-1:0][OWN_W-1:0] owners,
                                                logic [OWN_W-1:0] owner);
    logic [WAITS-1:0] bits;
    for (int w = 0; w < WAITS; w++) bits[w] = owners[w] == owner;
    return bits;
  endfunction

  // allocation and list contract of the bank
  if (ASSUME_INPUTS) begin : g_assume
    alloc_when_available :
    assume property (@(posedge clk) disable iff (!rst_n) !alloc_valid || alloc_available);

    free_a_of_unlisted_entry :
    assume property (@(posedge clk) disable iff (!rst_n)
        !free_a_valid || (live[free_a_index[IDX_W-1:0]] && !kept[free_a_index[IDX_W-1:0]]));

    free_b_of_unlisted_entry :
    assume property (@(posedge clk) disable iff (!rst_n)
        !free_b_valid || (live[free_b_index[IDX_W-1:0]] && !kept[free_b_index[IDX_W-1:0]]));

    frees_of_two_entries :
    assume property (@(posedge clk) disable iff (!rst_n)
        !(free_a_valid && free_b_valid
          && free_a_index[IDX_W-1:0] == free_b_index[IDX_W-1:0]));

    front_of_unlisted_entry :
    assume property (@(posedge clk) disable iff (!rst_n)
        !front_valid || (live[front_index[IDX_W-1:0]] && !listed[front_index[IDX_W-1:0]]));

    append_of_unlisted_entry :
    assume property (@(posedge clk) disable iff (!rst_n)
        !append_valid || (live[append_index[IDX_W-1:0]] && !listed[append_index[IDX_W-1:0]]
                          && !(front_valid
                               && front_index[IDX_W-1:0] == append_index[IDX_W-1:0])));

    splice_with_append :
    assume property (@(posedge clk) disable iff (!rst_n)
        !splice_valid || (append_valid && owner_splice != owner_append
                          && !(front_valid && owner_front == owner_splice)));

    pops_of_two_lists :
    assume property (@(posedge clk) disable iff (!rst_n) !(pop_a && pop_b && owner_a == owner_b));
  end else begin : g_assert
    alloc_when_available :
    assert property (@(posedge clk) disable iff (!rst_n) !alloc_valid || alloc_available);

    free_a_of_unlisted_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        !free_a_valid || (live[free_a_index[IDX_W-1:0]] && !kept[free_a_index[IDX_W-1:0]]));

    free_b_of_unlisted_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        !free_b_valid || (live[free_b_index[IDX_W-1:0]] && !kept[free_b_index[IDX_W-1:0]]));

    frees_of_two_entries :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(free_a_valid && free_b_valid
          && free_a_index[IDX_W-1:0] == free_b_index[IDX_W-1:0]));

    front_of_unlisted_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        !front_valid || (live[front_index[IDX_W-1:0]] && !listed[front_index[IDX_W-1:0]]));

    append_of_unlisted_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        !append_valid || (live[append_index[IDX_W-1:0]] && !listed[append_index[IDX_W-1:0]]
                          && !(front_valid
                               && front_index[IDX_W-1:0] == append_index[IDX_W-1:0])));

    splice_with_append :
    assert property (@(posedge clk) disable iff (!rst_n)
        !splice_valid || (append_valid && owner_splice != owner_append
                          && !(front_valid && owner_front == owner_splice)));

    pops_of_two_lists :
    assert property (@(posedge clk) disable iff (!rst_n) !(pop_a && pop_b && owner_a == owner_b));
  end

endmodule
