module sea_port_wrob_formal_checker
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter  int unsigned BURSTS        = 16,
    parameter  int unsigned STORES        = 32,
    // inputs are assumed in a proof and asserted in simulation
    parameter  bit          ASSUME_INPUTS = 1'b0,
    localparam int unsigned BURST_W       = (BURSTS > 1) ? $clog2(BURSTS) : 1,
    localparam int unsigned STORE_W       = (STORES > 1) ? $clog2(STORES) : 1,
    localparam int unsigned PENDING_W     = $clog2(STORES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                alloc_valid,
    input logic                alloc_ready,
    input logic [ BURST_W-1:0] alloc_burst,
    input logic [AXI_ID_W-1:0] alloc_id,

    input logic                store_ready,
    input logic [ STORE_W-1:0] store_slot,
    input logic                line_valid,
    input logic [ BURST_W-1:0] line_burst,
    input logic                line_close,
    input logic                line_new,
    input logic                line_merge,
    input logic [ STORE_W-1:0] line_merge_slot,
    input logic                line_merge_joined,
    input logic                line_amo,
    input logic [AXI_ID_W-1:0] line_amo_id,

    input logic               lookup_valid,
    input logic [STORE_W-1:0] lookup_slot,
    input logic               done_valid,
    input logic [STORE_W-1:0] done_slot,

    input logic [BURSTS-1:0][PENDING_W-1:0] pending,

    input logic                amo_valid,
    input logic [AXI_ID_W-1:0] amo_id,
    input logic                release_valid,
    input logic [ BURST_W-1:0] release_burst
);

  logic [ BURSTS-1:0]               live;
  logic [ BURSTS-1:0]               closed;
  logic [ BURSTS-1:0][AXI_ID_W-1:0] burst_full_id;
  logic [ BURSTS-1:0][  BURSTS-1:0] older;
  logic [ BURSTS-1:0]               same_id;
  logic [ BURSTS-1:0]               amo_open;

  logic [ STORES-1:0]               store_live;
  logic [ STORES-1:0]               store_booked;
  logic [ STORES-1:0]               store_amo;
  logic [ STORES-1:0][ BURST_W-1:0] store_burst;
  logic [ STORES-1:0][  BURSTS-1:0] store_bursts;
  logic                             book_valid;
  logic [STORE_W-1:0]               book_slot;
  logic                             lookup_q;
  logic                             booked_new;
  logic                             booked_merge;
  logic [BURST_W-1:0]               booked_burst;
  logic [STORE_W-1:0]               booked_merge_slot;
  logic [ STORES-1:0][  BURSTS-1:0] row_bursts;
  logic [ STORES-1:0]               row_live;
  logic [ STORES-1:0]               answered;
  logic [STORE_W-1:0]               lookup_slot_q;

  // earlier bursts of the same id still waiting
  always_comb begin
    for (int b = 0; b < BURSTS; b++) begin
      same_id[b] = live[b] && burst_full_id[b] == alloc_id
                && !(release_valid && release_burst == BURST_W'(b));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live     <= '0;
      closed   <= '0;
      amo_open <= '0;
    end else begin
      if (release_valid) begin
        live[release_burst] <= 1'b0;
      end
      if (amo_valid) begin
        amo_open[store_burst[done_slot]] <= 1'b0;
      end
      if (line_valid && line_close) begin
        closed[line_burst] <= 1'b1;
      end
      if (line_valid && line_amo) begin
        amo_open[line_burst] <= 1'b1;
      end
      if (alloc_valid) begin
        live[alloc_burst]   <= 1'b1;
        closed[alloc_burst] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BURSTS; b++) begin
      if (alloc_valid && alloc_burst == BURST_W'(b)) begin
        older[b] <= same_id;
      end else if (release_valid) begin
        older[b][release_burst] <= 1'b0;
      end
    end
    if (alloc_valid) begin
      burst_full_id[alloc_burst] <= alloc_id;
    end
  end

  // store slots from the new line to its completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_live   <= '0;
      store_booked <= '0;
      answered     <= '0;
      book_valid   <= 1'b0;
      lookup_q     <= 1'b0;
    end else begin
      book_valid <= line_valid && line_new;
      lookup_q   <= lookup_valid;
      if (lookup_valid) begin
        answered[lookup_slot] <= 1'b1;
      end
      if (line_valid && line_new) begin
        answered[store_slot] <= 1'b0;
      end
      if (book_valid) begin
        store_booked[book_slot] <= 1'b1;
      end
      if (done_valid) begin
        store_live[done_slot]   <= 1'b0;
        store_booked[done_slot] <= 1'b0;
      end
      if (line_valid && line_new) begin
        store_live[store_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    book_slot     <= store_slot;
    lookup_slot_q <= lookup_slot;
    if (line_valid && line_new) begin
      store_amo[store_slot]    <= line_amo;
      store_burst[store_slot]  <= line_burst;
      store_bursts[store_slot] <= BURSTS'(1) << line_burst;
    end
    if (line_valid && line_merge) begin
      store_bursts[line_merge_slot][line_burst] <= 1'b1;
    end
  end

  // rows as the store table books them, a cycle after the line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      booked_new   <= 1'b0;
      booked_merge <= 1'b0;
      row_live     <= '0;
    end else begin
      booked_new   <= line_valid && line_new;
      booked_merge <= line_valid && line_merge;
      if (done_valid) begin
        row_live[done_slot] <= 1'b0;
      end
      if (booked_new) begin
        row_live[book_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    booked_burst      <= line_burst;
    booked_merge_slot <= line_merge_slot;
    if (booked_new) begin
      row_bursts[book_slot] <= BURSTS'(1) << booked_burst;
    end
    if (booked_merge) begin
      row_bursts[booked_merge_slot][booked_burst] <= 1'b1;
    end
  end

  function automatic logic [PENDING_W-1:0] rows_of(
      logic [STORES-1:0] live_rows, logic [STORES-1:0][BURSTS-1:0] bursts, int unsigned burst);
    logic [PENDING_W-1:0] count;
    count = '0;
    for (int s = 0; s < STORES; s++) begin
      count += PENDING_W'(live_rows[s] && bursts[s][burst]);
    end
    return count;
  endfunction

  // every burst waits for exactly its live line requests
  for (genvar b = 0; b < BURSTS; b++) begin : g_pending
    pending_counts_rows :
    assert property (@(posedge clk) disable iff (!rst_n) pending[b] == rows_of(
        row_live, row_bursts, b
    ));
  end

  // b of one id leaves in acceptance order
  b_in_id_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !release_valid || older[release_burst] == '0);

  b_of_live_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !release_valid || live[release_burst]);

  // an atomic r beat names its own burst, once, and its b waits for it
  amo_r_of_its_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      !amo_valid || (store_amo[done_slot]
                     && amo_id == burst_full_id[store_burst[done_slot]]));

  amo_r_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !amo_valid || amo_open[store_burst[done_slot]]);

  amo_r_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(done_valid && store_amo[done_slot]) || amo_valid);

  b_after_amo_r :
  assert property (@(posedge clk) disable iff (!rst_n) !release_valid || !amo_open[release_burst]);

  // line and completion contract of the port
  if (ASSUME_INPUTS) begin : g_assume
    alloc_when_ready :
    assume property (@(posedge clk) disable iff (!rst_n) !alloc_valid || alloc_ready);

    line_of_open_burst :
    assume property (@(posedge clk) disable iff (!rst_n)
        !line_valid || (live[line_burst] && !closed[line_burst]));

    new_line_has_slot :
    assume property (@(posedge clk) disable iff (!rst_n) !(line_valid && line_new) || store_ready);

    amo_line_alone :
    assume property (@(posedge clk) disable iff (!rst_n)
        !(line_valid && line_amo) || (line_new && line_close && !amo_open[line_burst]
                                      && line_amo_id == burst_full_id[line_burst]));

    merge_into_store :
    assume property (@(posedge clk) disable iff (!rst_n)
        !(line_valid && line_merge) || (!line_new && store_live[line_merge_slot]
                                        && !store_amo[line_merge_slot]
                                        && !answered[line_merge_slot]
                                        && !(lookup_valid && lookup_slot == line_merge_slot)
                                        && line_merge_joined
                                           == store_bursts[line_merge_slot][line_burst]));

    lookup_after_booking :
    assume property (@(posedge clk) disable iff (!rst_n)
        !lookup_valid || (store_booked[lookup_slot]
                          && !(booked_merge && booked_merge_slot == lookup_slot)));

    done_after_lookup :
    assume property (@(posedge clk) disable iff (!rst_n)
        !done_valid || (lookup_q && lookup_slot_q == done_slot && store_booked[done_slot]));
  end else begin : g_assert
    alloc_when_ready :
    assert property (@(posedge clk) disable iff (!rst_n) !alloc_valid || alloc_ready);

    line_of_open_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        !line_valid || (live[line_burst] && !closed[line_burst]));

    new_line_has_slot :
    assert property (@(posedge clk) disable iff (!rst_n) !(line_valid && line_new) || store_ready);

    amo_line_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(line_valid && line_amo) || (line_new && line_close && !amo_open[line_burst]
                                      && line_amo_id == burst_full_id[line_burst]));

    merge_into_store :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(line_valid && line_merge) || (!line_new && store_live[line_merge_slot]
                                        && !store_amo[line_merge_slot]
                                        && !answered[line_merge_slot]
                                        && !(lookup_valid && lookup_slot == line_merge_slot)
                                        && line_merge_joined
                                           == store_bursts[line_merge_slot][line_burst]));

    lookup_after_booking :
    assert property (@(posedge clk) disable iff (!rst_n)
        !lookup_valid || (store_booked[lookup_slot]
                          && !(booked_merge && booked_merge_slot == lookup_slot)));

    done_after_lookup :
    assert property (@(posedge clk) disable iff (!rst_n)
        !done_valid || (lookup_q && lookup_slot_q == done_slot && store_booked[done_slot]));
  end

endmodule
