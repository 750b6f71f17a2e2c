module sea_port_rrob
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter  int unsigned SLOTS     = 32,
    parameter  int unsigned AMO_SLOTS = 4,
    localparam int unsigned SLOT_W    = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // allocation in acceptance order
    output logic                         alloc_ready,
    output logic      [      SLOT_W-1:0] alloc_slot,
    input  logic                         alloc_valid,
    input  logic      [    AXI_ID_W-1:0] alloc_id,
    input  logic      [  LINE_OFF_W-1:0] alloc_offset,
    input  logic      [             2:0] alloc_size,
    input  logic      [BEAT_COUNT_W-1:0] alloc_beats,
    input  logic      [  LINE_OFF_W-1:0] alloc_wrap,
    input  logic                         alloc_last,
    input  logic                         alloc_first,
    input  logic      [     ORDER_W-1:0] alloc_order,
    input  logic                         alloc_local,
    input  logic                         alloc_keep,
    input  logic                         alloc_reuse,
    input  logic      [      SLOT_W-1:0] alloc_first_slot,
    input  axi_resp_e                    alloc_resp,

    // every line of a burst is in a bank queue or handled locally, named by its first slot
    input logic              issued_valid,
    input logic [SLOT_W-1:0] issued_slot,
    input logic              local_issued_valid,
    input logic [SLOT_W-1:0] local_issued_slot,

    // read bursts, by handshake order entry, that no earlier write may still hold
    input logic [ORDER_ENTRIES-1:0] burst_clear,

    // line data from a bank, one beat at a time, written as it arrives
    input logic              write_valid,
    input logic [SLOT_W-1:0] write_slot,
    input logic              write_beat,
    input logic [BEAT_W-1:0] write_data,

    // the same beat a cycle later
    input logic                   fill_valid,
    input logic      [SLOT_W-1:0] fill_slot,
    input logic                   fill_last,
    input axi_resp_e              fill_resp,

    // atomic beats: bank answers are always taken, local errors wait
    input  logic      amo_valid,
    input  amo_beat_t amo_beat,
    input  logic      local_valid,
    output logic      local_ready,
    // verilator lint_off UNUSEDSIGNAL
    // a refused atomic's beat carries no value
    input  amo_beat_t local_beat,
    // verilator lint_on UNUSEDSIGNAL
    output logic      amo_sent,

    // slot retired after its last beat was read out
    output logic              release_valid,
    output logic [SLOT_W-1:0] release_slot,

    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast
);


  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
    logic                last;
    logic                zero;
  } meta_t;

  // fields a line needs only once it is chosen, kept in a register file
  typedef struct packed {
    logic [LINE_OFF_W-1:0]   offset;
    logic [BEAT_COUNT_W-1:0] beats;
    logic [2:0]              size;
    logic [LINE_OFF_W-1:0]   wrap;
    logic                    last;
    logic [AXI_ID_W-1:0]     id;
    logic                    zero;
    logic                    keep;
    logic                    reuse;
    logic [SLOT_W-1:0]       reuse_slot;
  } slot_fields_t;

  // slot table
  logic         [              SLOTS-1:0]               valid;
  logic         [              SLOTS-1:0]               done;
  logic         [              SLOTS-1:0]               has_prev;
  logic         [              SLOTS-1:0][  SLOT_W-1:0] prev;
  logic         [              SLOTS-1:0][AXI_ID_W-1:0] slot_id;
  slot_fields_t                                         alloc_fields;
  logic         [              SLOTS-1:0]               slot_first;
  logic         [              SLOTS-1:0][ ORDER_W-1:0] slot_order;
  logic         [              SLOTS-1:0]               issued;
  logic         [              SLOTS-1:0]               kept;
  logic         [              SLOTS-1:0]               followed;
  axi_resp_e    [              SLOTS-1:0]               slot_resp;

  // youngest slot of every id
  logic         [              SLOTS-1:0]               youngest;
  logic         [              SLOTS-1:0]               same_id;
  logic         [             SLOT_W-1:0]               same_id_slot;

  // sequencer
  logic                                                 seq_valid;
  logic         [             SLOT_W-1:0]               seq_slot;
  logic         [         LINE_OFF_W-1:0]               seq_offset;
  logic         [       BEAT_COUNT_W-1:0]               seq_left;
  logic         [                    2:0]               seq_size;
  logic         [         LINE_OFF_W-1:0]               seq_wrap;
  logic                                                 seq_last_line;
  logic         [           AXI_ID_W-1:0]               seq_id;
  axi_resp_e                                            seq_resp;
  logic                                                 seq_zero;
  logic                                                 seq_keep;
  logic                                                 seq_reuse;
  logic         [             SLOT_W-1:0]               seq_reuse_slot;
  logic         [             SLOT_W-1:0]               seq_data_slot;

  // next line, chosen a cycle ahead of the sequencer
  logic                                                 pick_valid;
  logic         [             SLOT_W-1:0]               pick_slot;
  slot_fields_t                                         pick;
  axi_resp_e                                            pick_resp;
  logic                                                 pick_load;
  logic                                                 picked_once;
  axi_resp_e                                            chosen_resp;
  logic                                                 tail_valid_line;
  logic         [             SLOT_W-1:0]               tail_slot;
  logic                                                 burst_open;
  logic         [              SLOTS-1:0]               priority_mask;
  logic         [              SLOTS-1:0]               masked;
  logic         [              SLOTS-1:0]               first_masked;
  logic         [              SLOTS-1:0]               first_any;

  logic                                                 issue;
  logic                                                 line_end;
  logic                                                 select_now;
  logic         [              SLOTS-1:0]               candidate;
  logic         [              SLOTS-1:0]               grant;
  logic         [             SLOT_W-1:0]               grant_index;
  logic                                                 grant_valid;
  logic                                                 load;

  meta_t                                                meta;
  logic                                                 meta_valid;
  logic         [             BEAT_W-1:0]               read_data;
  logic                                                 beat_valid;
  logic                                                 beat_pop;
  read_beat_t                                           beat_out;

  logic                                                 amo_in_valid;
  logic                                                 local_held;
  logic         [           AXI_ID_W-1:0]               local_id;
  axi_resp_e                                            local_resp;
  // verilator lint_off UNUSEDSIGNAL
  // room was reserved at address decode
  logic                                                 amo_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  amo_beat_t                                            amo_in;
  logic                                                 amo_out_valid;
  logic                                                 amo_pop;
  amo_beat_t                                            amo_out;
  logic         [         AXI_DATA_W-1:0]               amo_data;
  logic         [         AXI_STRB_W-1:0]               amo_lanes;

  // verilator lint_off UNUSEDSIGNAL
  // occupancy bounded by the decode credit
  logic         [$clog2(AMO_SLOTS+1)-1:0]               amo_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                 locked;
  logic                                                 hold;
  logic                                                 held_amo;
  logic                                                 pick_amo;

  // free slot
  always_comb begin
    alloc_ready = 1'b0;
    alloc_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!valid[s]) begin
        alloc_ready = 1'b1;
        alloc_slot  = SLOT_W'(s);
      end
    end
  end

  // the ram's output register is the r beat; the next beat is read as this one leaves
  assign issue = seq_valid && (!meta_valid || beat_pop);
  assign line_end = issue && (seq_left == BEAT_COUNT_W'(1));
  assign select_now = !seq_valid || line_end;
  assign release_valid = line_end;
  assign release_slot = seq_slot;

  // id heads and successors of lines already chosen, excluding the chosen ones; while the
  // last chosen line leaves its burst open only that burst's id may follow. A burst starts
  // once no earlier write can hold any of its lines, or once all its lines are queued, so
  // that an open burst never waits on a write stuck behind an atomic that waits for r room.
  // A burst whose first slot is kept for its return starts only once its second line has a
  // slot too, because that slot is the one its later lines and its return take in turn; with
  // only the kept slot, an open burst could wait for a slot that no other burst may free.
  assign tail_valid_line = pick_valid || seq_valid;
  assign tail_slot = pick_valid ? pick_slot : seq_slot;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      candidate[s] = valid[s] && done[s]
                  && (!slot_first[s] || issued[s] || burst_clear[slot_order[s]])
                  && (!kept[s] || followed[s])
                  && (!has_prev[s] || (tail_valid_line && prev[s] == tail_slot))
                  && !(pick_valid && pick_slot == SLOT_W'(s))
                  && !(seq_valid && seq_slot == SLOT_W'(s))
                  && (!burst_open || slot_id[s] == pick.id);
    end
  end

  // round robin: the lowest candidate above the last grant, else the lowest
  assign masked = candidate & priority_mask;
  assign first_masked = SLOTS'(lowest_one(PICK_W'(masked)));
  assign first_any = SLOTS'(lowest_one(PICK_W'(candidate)));
  assign grant = (masked != '0) ? first_masked : first_any;
  assign grant_valid = (candidate != '0);

  always_comb begin
    grant_index = '0;
    for (int s = 0; s < SLOTS; s++) begin
      grant_index |= grant[s] ? SLOT_W'(s) : '0;
    end
  end

  assign load = select_now && pick_valid;
  assign pick_load = (!pick_valid || load) && grant_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_mask <= '1;
      pick_valid    <= 1'b0;
      picked_once   <= 1'b0;
    end else begin
      if (pick_load) begin
        priority_mask <= SLOTS'(above_one(PICK_W'(grant)));
        picked_once   <= 1'b1;
      end
      if (pick_load) begin
        pick_valid <= 1'b1;
      end else if (load) begin
        pick_valid <= 1'b0;
      end
    end
  end

  // the chosen line's fields are read from the register file into its output register, which
  // holds them until the next choice; the response code changes with fills and stays in flops
  assign burst_open = picked_once && !pick.last;

  always_comb begin
    chosen_resp = RESP_OKAY;
    for (int s = 0; s < SLOTS; s++) begin
      chosen_resp = axi_resp_e'(chosen_resp | (grant[s] ? slot_resp[s] : RESP_OKAY));
    end
  end

  always_ff @(posedge clk) begin
    if (pick_load) begin
      pick_slot <= grant_index;
      pick_resp <= chosen_resp;
    end
  end

  assign alloc_fields.offset = alloc_offset;
  assign alloc_fields.beats = alloc_beats;
  assign alloc_fields.size = alloc_size;
  assign alloc_fields.wrap = alloc_wrap;
  assign alloc_fields.last = alloc_last;
  assign alloc_fields.id = alloc_id;
  assign alloc_fields.zero = alloc_local;
  assign alloc_fields.keep = alloc_keep;
  assign alloc_fields.reuse = alloc_reuse;
  assign alloc_fields.reuse_slot = alloc_first_slot;

  sea_ram_1r1w #(
      .DEPTH    (SLOTS),
      .WIDTH    ($bits(slot_fields_t)),
      .FLOP_BITS(FIELD_FLOP_BITS)
  ) u_field_ram (
      .clk          (clk),
      .read_enable  (pick_load),
      .read_address (grant_index),
      .read_data    (pick),
      .write_enable (alloc_valid),
      .write_address(alloc_slot),
      .write_data   (alloc_fields)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_valid <= 1'b0;
    end else if (load) begin
      seq_valid <= 1'b1;
    end else if (line_end) begin
      seq_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      seq_slot       <= pick_slot;
      seq_offset     <= pick.offset;
      seq_left       <= pick.beats;
      seq_size       <= pick.size;
      seq_wrap       <= pick.wrap;
      seq_last_line  <= pick.last;
      seq_id         <= pick.id;
      seq_resp       <= pick.reuse ? worst_resp(pick_resp, slot_resp[pick.reuse_slot]) : pick_resp;
      seq_zero       <= pick.zero;
      seq_keep       <= pick.keep;
      seq_reuse      <= pick.reuse;
      seq_reuse_slot <= pick.reuse_slot;
    end else if (issue) begin
      seq_offset <= next_offset(seq_offset, seq_size, seq_wrap);
      seq_left   <= seq_left - 1'b1;
    end
  end

  // the youngest slot of the new line's id, unless it leaves this cycle
  always_comb begin
    same_id_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      same_id[s] = valid[s] && youngest[s] && slot_id[s] == alloc_id
                && !(line_end && seq_slot == SLOT_W'(s));
      same_id_slot |= same_id[s] ? SLOT_W'(s) : '0;
    end
  end

  // slot table updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid    <= '0;
      done     <= '0;
      has_prev <= '0;
      youngest <= '0;
      issued   <= '0;
      kept     <= '0;
      followed <= '0;
    end else begin
      // a kept slot stays until the burst's last line has read its beats
      if (line_end && seq_keep) begin
        done[seq_slot] <= 1'b0;
      end else if (line_end) begin
        valid[seq_slot] <= 1'b0;
      end
      if (line_end && seq_reuse) begin
        valid[seq_reuse_slot] <= 1'b0;
      end
      if (line_end) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (prev[s] == seq_slot) begin
            has_prev[s] <= 1'b0;
          end
        end
        youngest[seq_slot] <= 1'b0;
      end
      if (fill_valid && fill_last) begin
        done[fill_slot] <= 1'b1;
      end
      if (alloc_valid) begin
        valid[alloc_slot]    <= 1'b1;
        done[alloc_slot]     <= alloc_local || alloc_reuse;
        has_prev[alloc_slot] <= same_id != '0;
        for (int i = 0; i < $bits(same_id); i++) begin
          if (same_id[i]) begin
            youngest[i] <= 1'b0;
          end
        end
        youngest[alloc_slot] <= 1'b1;
        issued[alloc_slot]   <= 1'b0;
        kept[alloc_slot]     <= alloc_keep;
        followed[alloc_slot] <= 1'b0;
      end
      if (alloc_valid && !alloc_first) begin
        followed[alloc_first_slot] <= 1'b1;
      end
      if (issued_valid) begin
        issued[issued_slot] <= 1'b1;
      end
      if (local_issued_valid) begin
        issued[local_issued_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      prev[alloc_slot]       <= same_id_slot;
      slot_id[alloc_slot]    <= alloc_id;
      slot_first[alloc_slot] <= alloc_first;
      slot_order[alloc_slot] <= alloc_order;
      slot_resp[alloc_slot]  <= alloc_resp;
    end
    if (fill_valid) begin
      slot_resp[fill_slot] <= worst_resp(slot_resp[fill_slot], fill_resp);
    end
  end

  // line data, one beat per ram word
  assign seq_data_slot = seq_reuse ? seq_reuse_slot : seq_slot;

  sea_ram_1r1w #(
      .DEPTH(SLOTS * BEATS_PER_LINE),
      .WIDTH(BEAT_W)
  ) u_line_ram (
      .clk          (clk),
      .read_enable  (issue),
      .read_address ({seq_data_slot, seq_offset[LINE_OFF_W-1]}),
      .read_data    (read_data),
      .write_enable (write_valid),
      .write_address({write_slot, write_beat}),
      .write_data   (write_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_valid <= 1'b0;
    end else if (issue) begin
      meta_valid <= 1'b1;
    end else if (beat_pop) begin
      meta_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      meta.id   <= seq_id;
      meta.resp <= seq_resp;
      meta.last <= seq_last_line && (seq_left == BEAT_COUNT_W'(1));
      meta.zero <= seq_zero || (seq_resp != RESP_OKAY);
    end
  end

  assign beat_valid = meta_valid;
  assign beat_out.id = meta.id;
  assign beat_out.resp = meta.resp;
  assign beat_out.last = meta.last;
  assign beat_out.data = meta.zero ? '0 : read_data;

  // atomic beats, room reserved at address decode
  // a refused atomic's beat waits in a register for a cycle without a bank answer, so the
  // response path does not reach the write acceptance
  assign local_ready = !local_held;
  assign amo_in_valid = amo_valid || local_held;
  assign amo_in = amo_valid ? amo_beat : '{
          id: local_id,
          resp: local_resp,
          offset: '0,
          wide: 1'b0,
          value: '0
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_held <= 1'b0;
    end else if (local_valid && local_ready) begin
      local_held <= 1'b1;
    end else if (!amo_valid) begin
      local_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (local_valid && local_ready) begin
      local_id   <= local_beat.id;
      local_resp <= local_beat.resp;
    end
  end

  sea_fifo #(
      .T    (amo_beat_t),
      .DEPTH(AMO_SLOTS)
  ) u_amo_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (amo_in_valid),
      .in_ready (amo_in_ready),
      .in_data  (amo_in),
      .out_valid(amo_out_valid),
      .out_ready(amo_pop),
      .out_data (amo_out),
      .count    (amo_count)
  );

  // old value in its lanes, zero elsewhere
  assign amo_lanes = beat_lanes(amo_out.wide ? 3'd3 : 3'd2, amo_out.offset);
  always_comb begin
    for (int i = 0; i < AXI_STRB_W; i++) begin
      amo_data[i*8+:8] = amo_lanes[i] ? amo_out.value[(i%8)*8+:8] : 8'h00;
    end
  end

  // r channel: atomics only between bursts, choice held until taken
  assign pick_amo = hold ? held_amo : (!locked && amo_out_valid);
  assign s_axi_rvalid = pick_amo ? amo_out_valid : beat_valid;
  assign s_axi_rid = pick_amo ? amo_out.id : beat_out.id;
  assign s_axi_rdata = pick_amo ? amo_data : beat_out.data;
  assign s_axi_rresp = pick_amo ? amo_out.resp : beat_out.resp;
  assign s_axi_rlast = pick_amo ? 1'b1 : beat_out.last;
  assign amo_pop = pick_amo && s_axi_rready;
  assign beat_pop = !pick_amo && s_axi_rready && beat_valid;
  assign amo_sent = amo_pop && amo_out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked   <= 1'b0;
      hold     <= 1'b0;
      held_amo <= 1'b0;
    end else begin
      hold     <= s_axi_rvalid && !s_axi_rready;
      held_amo <= pick_amo;
      if (beat_pop) begin
        locked <= !beat_out.last;
      end
    end
  end

endmodule
