module sea_port_wrob
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter  int unsigned BURSTS  = 16,
    parameter  int unsigned STORES  = 32,
    localparam int unsigned BURST_W = (BURSTS > 1) ? $clog2(BURSTS) : 1,
    localparam int unsigned STORE_W = (STORES > 1) ? $clog2(STORES) : 1
) (
    input logic clk,
    input logic rst_n,

    // burst slot, taken at address decode in acceptance order
    output logic                alloc_ready,
    output logic [ BURST_W-1:0] alloc_burst,
    input  logic                alloc_valid,
    input  logic [AXI_ID_W-1:0] alloc_id,

    // store slot for a new line request
    output logic               store_ready,
    output logic [STORE_W-1:0] store_slot,

    // one write line handled by the bank queues
    input logic                       line_valid,
    input logic      [   BURST_W-1:0] line_burst,
    input axi_resp_e                  line_resp,
    input logic                       line_close,
    input logic                       line_new,
    input logic                       line_merge,
    input logic      [   STORE_W-1:0] line_merge_slot,
    // the burst has already joined that line request
    input logic                       line_merge_joined,
    input logic                       line_amo,
    input logic      [  AXI_ID_W-1:0] line_amo_id,
    // verilator lint_off UNUSEDSIGNAL
    // the half of the operand is the beat the bank sends
    input logic      [LINE_OFF_W-1:0] line_amo_offset,
    // verilator lint_on UNUSEDSIGNAL
    input logic                       line_amo_wide,

    // a write or atomic answer as it arrives, to look up its store slot
    input logic               lookup_valid,
    input logic [STORE_W-1:0] lookup_slot,

    // an atomic's answer as it arrives, for its old value
    input logic               arrive_valid,
    input logic [STORE_W-1:0] arrive_slot,
    input logic [ BEAT_W-1:0] arrive_data,

    // write and atomic completions from the banks, a cycle after they arrive
    input logic                    done_valid,
    input logic      [STORE_W-1:0] done_slot,
    input axi_resp_e               done_resp,

    // atomic old value as an r beat
    output logic      amo_valid,
    output amo_beat_t amo_beat,

    // burst slot retired with its b
    output logic               release_valid,
    output logic [BURST_W-1:0] release_burst,

    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp
);

  localparam int unsigned PENDING_W = $clog2(STORES + 1);

  // line bookkeeping a cycle after the enqueue decision
  logic                                    booked_valid;
  logic      [ BURST_W-1:0]                booked_burst;
  axi_resp_e                               booked_resp;
  logic                                    booked_close;
  logic                                    booked_new;
  logic      [ STORE_W-1:0]                booked_slot;
  logic                                    booked_merge;
  logic      [ STORE_W-1:0]                booked_merge_slot;
  logic                                    booked_merge_joined;
  logic                                    booked_amo;
  logic      [AXI_ID_W-1:0]                booked_amo_id;
  logic      [         4:0]                booked_amo_offset;
  logic                                    booked_amo_wide;

  // burst table
  logic      [  BURSTS-1:0]                valid;
  logic      [  BURSTS-1:0]                closed;
  logic      [  BURSTS-1:0]                has_prev;
  logic      [  BURSTS-1:0][  BURST_W-1:0] prev;
  logic      [  BURSTS-1:0][ AXI_ID_W-1:0] burst_id;
  logic      [  BURSTS-1:0][PENDING_W-1:0] pending;
  axi_resp_e [  BURSTS-1:0]                burst_resp;

  logic      [  BURSTS-1:0]                youngest;
  logic      [  BURSTS-1:0]                same_id;
  logic      [ BURST_W-1:0]                same_id_burst;

  // store table: the bursts every issued line request completes, in a register file read as
  // the answer arrives, so its row is out a cycle later with the completion
  typedef struct packed {
    logic [BURSTS-1:0]   bursts;
    logic                amo;
    logic [AXI_ID_W-1:0] amo_id;
    logic [4:0]          amo_offset;
    logic                amo_wide;
  } store_row_t;

  logic        [ STORES-1:0]      store_valid;
  store_row_t                     store_row;
  store_row_t                     store_write;
  store_row_t                     store_write_mask;
  logic        [ STORES-1:0][4:2] store_amo_offset;
  logic        [ STORES-1:0]      store_amo_wide;

  logic        [ BURSTS-1:0]      increment;
  logic        [ BURSTS-1:0]      decrement;
  logic        [ BURSTS-1:0]      done_bursts;
  axi_resp_e   [ BURSTS-1:0]      line_resp_for;
  axi_resp_e   [ BURSTS-1:0]      done_resp_for;
  logic        [ BURSTS-1:0]      candidate;
  // verilator lint_off UNUSEDSIGNAL
  // one-hot grant not needed, the index is
  logic        [ BURSTS-1:0]      grant;
  logic        [        1:0]      b_count;
  // verilator lint_on UNUSEDSIGNAL
  logic        [BURST_W-1:0]      grant_index;
  logic                           grant_valid;
  logic                           b_ready;
  logic                           retire;
  write_resp_t                    b_in;
  write_resp_t                    b_out;

  logic        [        4:0]      amo_offset;
  logic        [       63:0]      amo_value;
  logic        [        4:2]      arrive_offset;
  logic        [       63:0]      arrive_value;

  // free slots
  always_comb begin
    alloc_ready = 1'b0;
    alloc_burst = '0;
    for (int b = BURSTS - 1; b >= 0; b--) begin
      if (!valid[b]) begin
        alloc_ready = 1'b1;
        alloc_burst = BURST_W'(b);
      end
    end
  end

  always_comb begin
    store_ready = 1'b0;
    store_slot  = '0;
    for (int s = STORES - 1; s >= 0; s--) begin
      if (!store_valid[s]) begin
        store_ready = 1'b1;
        store_slot  = STORE_W'(s);
      end
    end
  end

  // a line's store slot is taken in the cycle of its enqueue decision, so the next line sees it
  // taken; the rest of its bookkeeping is registered first, which keeps the decision off the
  // burst table. A line's completion comes from a bank several cycles later, after both.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      booked_valid <= 1'b0;
    end else begin
      booked_valid <= line_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid) begin
      booked_burst        <= line_burst;
      booked_resp         <= line_resp;
      booked_close        <= line_close;
      booked_new          <= line_new;
      booked_slot         <= store_slot;
      booked_merge        <= line_merge;
      booked_merge_slot   <= line_merge_slot;
      booked_merge_joined <= line_merge_joined;
      booked_amo          <= line_amo;
      booked_amo_id       <= line_amo_id;
      booked_amo_offset   <= line_amo_offset[4:0];
      booked_amo_wide     <= line_amo_wide;
    end
  end

  // responses folded into each burst
  always_comb begin
    for (int b = 0; b < BURSTS; b++) begin
      line_resp_for[b] = (booked_valid && booked_burst == BURST_W'(b)) ? booked_resp : RESP_OKAY;
      done_resp_for[b] = done_bursts[b] ? done_resp : RESP_OKAY;
    end
  end

  // pending line requests per burst
  assign done_bursts = done_valid ? store_row.bursts : '0;
  always_comb begin
    for (int b = 0; b < BURSTS; b++) begin
      increment[b] = booked_valid && booked_burst == BURST_W'(b)
                  && (booked_new || (booked_merge && !booked_merge_joined));
      decrement[b] = done_bursts[b];
    end
  end

  // b release: id heads whose lines are all performed
  always_comb begin
    for (int b = 0; b < BURSTS; b++) begin
      candidate[b] = valid[b] && closed[b] && !has_prev[b] && pending[b] == '0;
    end
  end

  sea_rr_arb #(
      .N(BURSTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (candidate),
      .advance    (retire),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign retire = grant_valid && b_ready;

  // the youngest burst of the new burst's id, unless it retires this cycle
  always_comb begin
    same_id_burst = '0;
    for (int b = 0; b < BURSTS; b++) begin
      same_id[b] = valid[b] && youngest[b] && burst_id[b] == alloc_id
                && !(retire && grant_index == BURST_W'(b));
      same_id_burst |= same_id[b] ? BURST_W'(b) : '0;
    end
  end
  assign release_valid = retire;
  assign release_burst = grant_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid    <= '0;
      closed   <= '0;
      has_prev <= '0;
      youngest <= '0;
      pending  <= '0;
    end else begin
      for (int b = 0; b < BURSTS; b++) begin
        if (increment[b] && !decrement[b]) begin
          pending[b] <= pending[b] + 1'b1;
        end else if (decrement[b] && !increment[b]) begin
          pending[b] <= pending[b] - 1'b1;
        end
      end
      if (retire) begin
        valid[grant_index] <= 1'b0;
        for (int b = 0; b < BURSTS; b++) begin
          if (prev[b] == grant_index) begin
            has_prev[b] <= 1'b0;
          end
        end
        youngest[grant_index] <= 1'b0;
      end
      if (booked_valid && booked_close) begin
        closed[booked_burst] <= 1'b1;
      end
      if (alloc_valid) begin
        valid[alloc_burst] <= 1'b1;
        closed[alloc_burst] <= 1'b0;
        has_prev[alloc_burst] <= same_id != '0;
        for (int i = 0; i < $bits(same_id); i++) begin
          if (same_id[i]) begin
            youngest[i] <= 1'b0;
          end
        end
        youngest[alloc_burst] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BURSTS; b++) begin
      if (alloc_valid && alloc_burst == BURST_W'(b)) begin
        burst_resp[b] <= RESP_OKAY;
      end else begin
        burst_resp[b] <= worst_resp(burst_resp[b], worst_resp(line_resp_for[b], done_resp_for[b]));
      end
    end
    if (alloc_valid) begin
      prev[alloc_burst]     <= same_id_burst;
      burst_id[alloc_burst] <= alloc_id;
    end
  end

  // store slots live from the new line request to its completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_valid <= '0;
    end else begin
      if (done_valid) begin
        store_valid[done_slot] <= 1'b0;
      end
      if (line_valid && line_new) begin
        store_valid[store_slot] <= 1'b1;
      end
    end
  end

  // a new line writes its whole row, a merge only its burst's bit
  assign store_write.bursts = BURSTS'(1) << booked_burst;
  assign store_write.amo = booked_amo;
  assign store_write.amo_id = booked_amo_id;
  assign store_write.amo_offset = booked_amo_offset;
  assign store_write.amo_wide = booked_amo_wide;
  assign store_write_mask = booked_new ? '1 : {store_write.bursts, ($bits(
      store_row_t
  ) - BURSTS)'(0)};

  sea_ram_1r1w_mask #(
      .DEPTH    (STORES),
      .WIDTH    ($bits(store_row_t)),
      .FLOP_BITS(FIELD_FLOP_BITS)
  ) u_store_ram (
      .clk          (clk),
      .read_enable  (lookup_valid),
      .read_address (lookup_slot),
      .read_data    (store_row),
      .write_enable (booked_valid && (booked_new || booked_merge)),
      .write_address(booked_new ? booked_slot : booked_merge_slot),
      .write_data   (store_write),
      .write_mask   (store_write_mask)
  );

  always_ff @(posedge clk) begin
    if (booked_valid && booked_new) begin
      store_amo_offset[booked_slot] <= booked_amo_offset[4:2];
      store_amo_wide[booked_slot]   <= booked_amo_wide;
    end
  end

  // old value from the one beat, which holds the operand, taken as the beat arrives; zero on
  // an error
  assign arrive_offset = store_amo_offset[arrive_slot];
  assign arrive_value = store_amo_wide[arrive_slot] ? arrive_data[64*arrive_offset[4:3]+:64]
                                                    : {2{arrive_data[32*arrive_offset+:32]}};

  always_ff @(posedge clk) begin
    if (arrive_valid) begin
      amo_value <= arrive_value;
    end
  end

  assign amo_offset = store_row.amo_offset;
  assign amo_valid = done_valid && store_row.amo;
  assign amo_beat.id = store_row.amo_id;
  assign amo_beat.resp = done_resp;
  assign amo_beat.offset = amo_offset;
  assign amo_beat.wide = store_row.amo_wide;
  assign amo_beat.value = (done_resp == RESP_OKAY) ? amo_value : '0;

  // b queue
  assign b_in.id = burst_id[grant_index];
  assign b_in.resp = burst_resp[grant_index];

  sea_fifo #(
      .T    (write_resp_t),
      .DEPTH(2)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (grant_valid),
      .in_ready (b_ready),
      .in_data  (b_in),
      .out_valid(s_axi_bvalid),
      .out_ready(s_axi_bready),
      .out_data (b_out),
      .count    (b_count)
  );

  assign s_axi_bid   = b_out.id;
  assign s_axi_bresp = b_out.resp;

endmodule
