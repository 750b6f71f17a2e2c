module sea_victim_buf
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0,
    parameter int unsigned FILLS      = 8,
    parameter bit          DEVICE_MEM = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // s6 allocates first, s3 takes the next free entry
    input  logic                    alloc_s6_valid,
    input  logic [ LINE_ADDR_W-1:0] alloc_s6_line,
    output logic                    alloc_s6_available,
    output logic [VICTIM_IDX_W-1:0] alloc_s6_index,
    input  logic                    alloc_s3_valid,
    // an acknowledged, draining entry taken again by the head of its own list
    input  logic                    alloc_s3_reuse,
    input  logic [VICTIM_IDX_W-1:0] alloc_s3_reuse_index,
    input  logic [ LINE_ADDR_W-1:0] alloc_s3_line,
    output logic                    alloc_s3_available,
    output logic [VICTIM_IDX_W-1:0] alloc_s3_index,

    input logic                    data_valid,
    input logic [VICTIM_IDX_W-1:0] data_index,
    input logic [      LINE_W-1:0] data_line,
    input logic                    data_poison,

    input logic                    snoop_inv_valid,
    input logic [VICTIM_IDX_W-1:0] snoop_inv_index,

    // line for a snoop answer, a cycle after the read
    input  logic                    snoop_read_valid,
    input  logic [VICTIM_IDX_W-1:0] snoop_read_index,
    output logic [      LINE_W-1:0] snoop_read_data,

    // dirty evict header out, and its data beats
    output logic                         send_valid,
    output logic      [VICTIM_IDX_W-1:0] send_index,
    output logic      [ LINE_ADDR_W-1:0] send_line,
    input  logic                         send_taken,
    output logic                         wb_valid,
    input  logic                         wb_ready,
    output d2h_data_t                    wb_beat,

    input logic                    ack_valid,
    input logic [VICTIM_IDX_W-1:0] ack_index,

    // draining and release
    input logic   [VICTIMS_PER_BANK-1:0]                  list_nonempty,
    // entries that take no waiters
    input logic   [VICTIMS_PER_BANK-1:0]                  entry_closed,
    input logic                                           reentry_busy,
    input owner_t                                         reentry_origin,
    input logic   [           FILLS-1:0]                  fill_draining,
    input logic   [           FILLS-1:0][LINE_ADDR_W-1:0] fill_lines,
    input logic                                           fill_drain_start,

    output logic [VICTIMS_PER_BANK-1:0]                  entry_valid,
    output logic [VICTIMS_PER_BANK-1:0][LINE_ADDR_W-1:0] entry_line,
    output logic [VICTIMS_PER_BANK-1:0]                  entry_draining,
    output logic [VICTIMS_PER_BANK-1:0]                  entry_snooped,
    output logic [VICTIMS_PER_BANK-1:0]                  entry_poison,
    output logic                                         entry_released,
    output logic [VICTIMS_PER_BANK-1:0]                  entry_acked,
    output logic [VICTIMS_PER_BANK-1:0]                  entry_unacked,

    // an entry made by a line operation: WbClean for a clean, and the operation's done at the
    // WbAck
    input  logic     alloc_s3_clean,
    input  logic     alloc_s3_op,
    input  op_src_e  alloc_s3_source,
    output logic     send_clean,
    output logic     op_done_valid,
    output op_done_t op_done,

    // d build: entries of device window lines are written to device memory, two beats from the
    // ram, and stay until the write's done
    input  logic                        alloc_s6_device,
    input  logic                        alloc_s3_device,
    output logic                        write_valid,
    input  logic                        write_ready,
    output logic [     LINE_ADDR_W-1:0] write_line,
    output logic [    VICTIM_IDX_W-1:0] write_victim,
    output logic                        write_beat,
    output logic                        write_poison,
    output logic [          BEAT_W-1:0] write_data,
    output logic                        cancel_valid,
    output logic [    VICTIM_IDX_W-1:0] cancel_victim,
    input  logic                        write_done,
    input  logic [    VICTIM_IDX_W-1:0] write_done_victim,
    output logic                        write_sent,
    output logic [VICTIMS_PER_BANK-1:0] entry_device
);

  localparam int unsigned V = VICTIMS_PER_BANK;

  logic      [           V-1:0]                  valid_q;
  logic      [           V-1:0]                  ready_q;
  logic      [           V-1:0]                  sent_q;
  logic      [           V-1:0]                  acked_q;
  logic      [           V-1:0]                  drain_q;
  logic      [           V-1:0]                  snooped_q;
  logic      [           V-1:0]                  poison_q;
  logic      [           V-1:0]                  clean_q;
  logic      [           V-1:0]                  op_q;
  op_src_e                                       source_q              [V];
  logic      [           V-1:0][LINE_ADDR_W-1:0] line_q;
  logic      [      LINE_W-1:0]                  ram_data;
  logic                                          ram_read;
  logic      [VICTIM_IDX_W-1:0]                  ram_read_index;

  logic                                          stream_room;
  logic                                          stream_valid;
  logic      [VICTIM_IDX_W-1:0]                  stream_index;
  logic                                          stream_pop;
  logic                                          stream_issue;
  logic                                          stream_beat_q;
  logic                                          pending_q;
  logic                                          pending_beat_q;
  logic                                          wb_valid_q;
  d2h_data_t                                     wb_beat_q;

  logic      [           V-1:0]                  release_now;
  logic                                          drain_candidate_valid;
  logic      [VICTIM_IDX_W-1:0]                  drain_candidate;
  logic                                          drain_blocked;
  logic      [VICTIM_IDX_W-1:0]                  alloc_s3_target;
  logic      [VICTIM_IDX_W-1:0]                  drain_from_q;

  // device memory writes, one entry at a time
  logic      [           V-1:0]                  device_q;
  logic      [           V-1:0]                  written_q;
  logic      [           V-1:0]                  cancel_q;
  logic                                          device_found;
  logic      [VICTIM_IDX_W-1:0]                  device_candidate;
  logic                                          device_start;
  logic                                          device_active_q;
  logic      [VICTIM_IDX_W-1:0]                  device_index_q;
  logic                                          device_issue;
  logic                                          host_op_done;
  logic      [           V-1:0]                  owed_q;
  logic                                          owed_found;
  logic      [VICTIM_IDX_W-1:0]                  owed_index;
  logic      [VICTIM_IDX_W-1:0]                  op_done_index;
  logic                                          device_read_q;
  logic                                          device_pending_q;
  logic                                          write_valid_q;
  logic                                          write_beat_q;
  logic      [      LINE_W-1:0]                  write_line_q;
  logic                                          write_take;
  logic                                          write_last;
  logic                                          cancel_found;
  logic      [VICTIM_IDX_W-1:0]                  cancel_index;

  always_comb begin
    alloc_s6_available = 1'b0;
    alloc_s6_index     = '0;
    for (int v = int'(V) - 1; v >= 0; v--) begin
      if (!valid_q[v]) begin
        alloc_s6_available = 1'b1;
        alloc_s6_index     = VICTIM_IDX_W'(v);
      end
    end
    alloc_s3_available = 1'b0;
    alloc_s3_index     = '0;
    for (int v = int'(V) - 1; v >= 0; v--) begin
      if (!valid_q[v] && !(alloc_s6_valid && alloc_s6_index == VICTIM_IDX_W'(v))) begin
        alloc_s3_available = 1'b1;
        alloc_s3_index     = VICTIM_IDX_W'(v);
      end
    end
  end

  assign alloc_s3_target = alloc_s3_reuse ? alloc_s3_reuse_index : alloc_s3_index;

  // oldest-index entry ready to send, while the data stream has room for it
  always_comb begin
    send_valid = 1'b0;
    send_index = '0;
    for (int v = int'(V) - 1; v >= 0; v--) begin
      if (valid_q[v] && ready_q[v] && !sent_q[v] && !device_q[v]) begin
        send_valid = stream_room;
        send_index = VICTIM_IDX_W'(v);
      end
    end
  end

  // lines in the ram; a snoop answer's read comes first, the writeback stream takes the
  // cycles it leaves
  assign ram_read = snoop_read_valid || stream_issue || device_issue;
  always_comb begin
    if (snoop_read_valid) ram_read_index = snoop_read_index;
    else if (stream_issue) ram_read_index = stream_index;
    else ram_read_index = device_index_q;
  end

  sea_ram_1r1w #(
      .DEPTH(V),
      .WIDTH(LINE_W),
      .FLOP_BITS(RAM_FLOP_BITS_MAX)
  ) u_ram (
      .clk          (clk),
      .read_enable  (ram_read),
      .read_address (ram_read_index),
      .read_data    (ram_data),
      .write_enable (data_valid),
      .write_address(data_index),
      .write_data   (data_line)
  );

  assign snoop_read_data = ram_data;

  // entries whose header has gone, streamed one beat every other cycle; the entry stays
  // until its WbAck, which the home sends only after the data
  sea_fifo #(
      .T    (logic [VICTIM_IDX_W-1:0]),
      .DEPTH(2)
  ) u_stream (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (send_taken),
      .in_ready (stream_room),
      .in_data  (send_index),
      .out_valid(stream_valid),
      .out_ready(stream_pop),
      .out_data (stream_index),
      // verilator lint_off PINCONNECTEMPTY
      // the send waits on in_ready
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign stream_issue = stream_valid && !snoop_read_valid && !pending_q
                        && (!wb_valid_q || wb_ready);
  assign stream_pop = stream_issue && stream_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_beat_q <= 1'b0;
      pending_q     <= 1'b0;
      wb_valid_q    <= 1'b0;
    end else begin
      if (stream_issue) stream_beat_q <= !stream_beat_q;
      pending_q <= stream_issue;
      if (pending_q) wb_valid_q <= 1'b1;
      else if (wb_ready) wb_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_issue) begin
      pending_beat_q <= stream_beat_q;
      wb_beat_q.kind <= DDATA_WRITEBACK;
      wb_beat_q.tag <= LINK_TAG_W'({
        1'b1, BANK_IDX_W'(BANK_INDEX), MSHR_IDX_W'(stream_index), MSHR_GEN_W'(0)
      });
      wb_beat_q.poison <= poison_q[stream_index];
    end
    if (pending_q) begin
      wb_beat_q.beat <= pending_beat_q;
      wb_beat_q.data <= pending_beat_q ? ram_data[BEAT_W+:BEAT_W] : ram_data[0+:BEAT_W];
    end
  end

  assign wb_valid  = wb_valid_q;
  assign wb_beat   = wb_beat_q;

  assign send_line = line_q[send_index];

  // an acknowledged entry drains its waiters only while no other owner of the line drains.
  // the candidate is looked for from a pointer that moves past each one tried, so an entry
  // blocked by its line does not keep the other entries from draining. a closed entry has no
  // waiters, so its line never blocks it
  always_comb begin
    drain_candidate_valid = 1'b0;
    drain_candidate       = '0;
    for (int k = int'(V) - 1; k >= 0; k--) begin
      logic [VICTIM_IDX_W-1:0] v;
      v = drain_from_q + VICTIM_IDX_W'(k);
      if (valid_q[v] && acked_q[v] && !drain_q[v]) begin
        drain_candidate_valid = 1'b1;
        drain_candidate       = v;
      end
    end
    drain_blocked = fill_drain_start;
    for (int unsigned f = 0; f < FILLS; f++) begin
      if (fill_draining[f] && fill_lines[f] == line_q[drain_candidate]) drain_blocked = 1'b1;
    end
    for (int unsigned v = 0; v < V; v++) begin
      if (valid_q[v] && drain_q[v] && line_q[v] == line_q[drain_candidate]) drain_blocked = 1'b1;
    end
    if (entry_closed[drain_candidate]) drain_blocked = 1'b0;
  end

  always_comb begin
    for (int unsigned v = 0; v < V; v++) begin
      release_now[v] = valid_q[v] && drain_q[v] && !list_nonempty[v] && !owed_q[v]
                       && !(reentry_busy && reentry_origin.victim
                            && reentry_origin.index == FILL_IDX_W'(v));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      ready_q   <= '0;
      sent_q    <= '0;
      acked_q   <= '0;
      drain_q   <= '0;
      snooped_q <= '0;
      poison_q  <= '0;
      clean_q   <= '0;
      op_q      <= '0;
    end else begin
      for (int unsigned v = 0; v < V; v++) begin
        if (release_now[v]) valid_q[v] <= 1'b0;
      end
      if (alloc_s6_valid) begin
        clean_q[alloc_s6_index]   <= 1'b0;
        op_q[alloc_s6_index]      <= 1'b0;
        valid_q[alloc_s6_index]   <= 1'b1;
        ready_q[alloc_s6_index]   <= 1'b0;
        sent_q[alloc_s6_index]    <= 1'b0;
        acked_q[alloc_s6_index]   <= 1'b0;
        drain_q[alloc_s6_index]   <= 1'b0;
        snooped_q[alloc_s6_index] <= 1'b0;
      end
      if (alloc_s3_valid) begin
        clean_q[alloc_s3_target]   <= alloc_s3_clean;
        op_q[alloc_s3_target]      <= alloc_s3_op;
        valid_q[alloc_s3_target]   <= 1'b1;
        ready_q[alloc_s3_target]   <= 1'b0;
        sent_q[alloc_s3_target]    <= 1'b0;
        acked_q[alloc_s3_target]   <= 1'b0;
        drain_q[alloc_s3_target]   <= 1'b0;
        snooped_q[alloc_s3_target] <= 1'b0;
      end
      if (data_valid) begin
        ready_q[data_index]  <= 1'b1;
        poison_q[data_index] <= data_poison;
      end
      if (send_taken) sent_q[send_index] <= 1'b1;
      if (device_start) sent_q[device_candidate] <= 1'b1;
      if (ack_valid) acked_q[ack_index] <= 1'b1;
      if (DEVICE_MEM && write_done) acked_q[write_done_victim] <= 1'b1;
      if (snoop_inv_valid) snooped_q[snoop_inv_index] <= 1'b1;
      if (drain_candidate_valid && !drain_blocked) drain_q[drain_candidate] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) drain_from_q <= '0;
    else if (drain_candidate_valid) drain_from_q <= drain_candidate + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (alloc_s6_valid) line_q[alloc_s6_index] <= alloc_s6_line;
    if (alloc_s3_valid) line_q[alloc_s3_target] <= alloc_s3_line;
    if (alloc_s3_valid) source_q[alloc_s3_target] <= alloc_s3_source;
  end

  assign send_clean     = clean_q[send_index];

  // the data is in the entry before its header can be sent, so the poison is final at the ack.
  // a device memory write's done takes the output in a cycle without a WbAck of an operation,
  // and waits in its entry otherwise
  assign host_op_done   = ack_valid && op_q[ack_index];
  assign op_done_valid  = host_op_done || owed_found;
  assign op_done_index  = host_op_done ? ack_index : owed_index;
  assign op_done.source = source_q[op_done_index];
  assign op_done.error  = poison_q[op_done_index];

  always_comb begin
    owed_found = 1'b0;
    owed_index = '0;
    for (int v = int'(V) - 1; v >= 0; v--) begin
      if (owed_q[v]) begin
        owed_found = 1'b1;
        owed_index = VICTIM_IDX_W'(v);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      if (owed_found && !host_op_done) owed_q[owed_index] <= 1'b0;
      if (DEVICE_MEM && write_done && op_q[write_done_victim]) owed_q[write_done_victim] <= 1'b1;
    end
  end

  // device memory writes: the entry's line is read once, in a cycle the snoop answers and the
  // writeback stream leave free, and waits in a register for the master
  always_comb begin
    device_found     = 1'b0;
    device_candidate = '0;
    for (int v = int'(V) - 1; v >= 0; v--) begin
      if (valid_q[v] && ready_q[v] && !sent_q[v] && device_q[v]) begin
        device_found     = 1'b1;
        device_candidate = VICTIM_IDX_W'(v);
      end
    end
  end

  assign device_start = DEVICE_MEM && device_found && !device_active_q;
  assign write_take   = write_valid_q && write_ready;
  assign write_last   = write_take && write_beat_q;
  assign device_issue = device_active_q && !device_read_q && !snoop_read_valid && !stream_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      device_active_q  <= 1'b0;
      device_read_q    <= 1'b0;
      device_pending_q <= 1'b0;
      write_valid_q    <= 1'b0;
      write_beat_q     <= 1'b0;
    end else begin
      device_pending_q <= device_issue;
      if (device_start) begin
        device_active_q <= 1'b1;
        device_read_q   <= 1'b0;
      end else begin
        if (device_issue) device_read_q <= 1'b1;
        if (write_last) device_active_q <= 1'b0;
      end
      if (device_pending_q) begin
        write_valid_q <= 1'b1;
        write_beat_q  <= 1'b0;
      end else if (write_take) begin
        write_valid_q <= !write_beat_q;
        write_beat_q  <= 1'b1;
      end
    end
  end

  // the line is read once and held for its two beats, so beat 1 follows beat 0 at once
  always_ff @(posedge clk) begin
    if (device_start) device_index_q <= device_candidate;
    if (device_pending_q) write_line_q <= ram_data;
  end

  assign write_valid  = write_valid_q;
  assign write_line   = line_q[device_index_q];
  assign write_victim = device_index_q;
  assign write_beat   = write_beat_q;
  assign write_poison = poison_q[device_index_q];
  assign write_data   = write_beat_q ? write_line_q[BEAT_W+:BEAT_W] : write_line_q[0+:BEAT_W];
  assign write_sent   = write_last;

  // a snoop took the data of an entry whose write the master side holds: cancel the write so
  // that it does not land after a later host write of the line. a write still streaming is
  // cancelled once its second beat is taken, and a write already done needs no cancel
  always_comb begin
    cancel_found = 1'b0;
    cancel_index = '0;
    for (int v = int'(V) - 1; v >= 0; v--) begin
      if (cancel_q[v]) begin
        cancel_found = 1'b1;
        cancel_index = VICTIM_IDX_W'(v);
      end
    end
  end

  assign cancel_valid  = DEVICE_MEM && cancel_found;
  assign cancel_victim = cancel_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      device_q  <= '0;
      written_q <= '0;
      cancel_q  <= '0;
    end else begin
      if (cancel_found) cancel_q[cancel_index] <= 1'b0;
      if (write_last) begin
        written_q[device_index_q] <= 1'b1;
        if (snooped_q[device_index_q]
            || (snoop_inv_valid && snoop_inv_index == device_index_q)) begin
          cancel_q[device_index_q] <= 1'b1;
        end
      end
      if (snoop_inv_valid && device_q[snoop_inv_index] && written_q[snoop_inv_index]
          && !acked_q[snoop_inv_index]
          && !(write_done && write_done_victim == snoop_inv_index)) begin
        cancel_q[snoop_inv_index] <= 1'b1;
      end
      if (write_done) cancel_q[write_done_victim] <= 1'b0;
      if (alloc_s6_valid) begin
        device_q[alloc_s6_index]  <= DEVICE_MEM && alloc_s6_device;
        written_q[alloc_s6_index] <= 1'b0;
        cancel_q[alloc_s6_index]  <= 1'b0;
      end
      if (alloc_s3_valid) begin
        device_q[alloc_s3_target]  <= DEVICE_MEM && alloc_s3_device;
        written_q[alloc_s3_target] <= 1'b0;
        cancel_q[alloc_s3_target]  <= 1'b0;
      end
    end
  end

  assign entry_device   = device_q;

  assign entry_valid    = valid_q;
  assign entry_line     = line_q;
  assign entry_draining = valid_q & drain_q;
  assign entry_snooped  = snooped_q;
  assign entry_poison   = poison_q;
  assign entry_released = release_now != '0;
  assign entry_acked    = valid_q & acked_q;
  assign entry_unacked  = valid_q & sent_q & ~acked_q;

endmodule
