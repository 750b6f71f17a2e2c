module sea_devmem_write
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter  int unsigned BANKS        = 4,
    parameter  int unsigned WRITE_SLOTS  = 32,
    parameter  int unsigned QUEUE_DEPTH  = 16,
    localparam int unsigned VICTIM_SLOTS = BANKS * VICTIMS_PER_BANK,
    localparam int unsigned PENDING      = QUEUE_DEPTH + WRITE_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // victim beats, lines already device memory offsets
    input  logic [       BANKS-1:0]                   victim_valid,
    output logic [       BANKS-1:0]                   victim_ready,
    input  logic [       BANKS-1:0][ LINE_ADDR_W-1:0] victim_line,
    input  logic [       BANKS-1:0][VICTIM_IDX_W-1:0] victim_index,
    input  logic [       BANKS-1:0]                   victim_beat,
    input  logic [       BANKS-1:0]                   victim_poison,
    input  logic [       BANKS-1:0][      BEAT_W-1:0] victim_data,
    input  logic [       BANKS-1:0]                   cancel_valid,
    input  logic [       BANKS-1:0][VICTIM_IDX_W-1:0] cancel_index,
    output logic [       BANKS-1:0]                   victim_done,
    output logic [VICTIM_IDX_W-1:0]                   victim_done_index,
    output logic                                      victim_done_cancelled,

    // host write data, by host tag
    input logic                  host_data_valid,
    input logic [HOST_TAG_W-1:0] host_data_tag,
    input logic                  host_data_beat,
    input logic                  host_data_poison,
    input logic [  BEAT_W/8-1:0] host_data_mask,
    input logic [    BEAT_W-1:0] host_data,

    // host writes
    input  logic                   host_write_valid,
    output logic                   host_write_ready,
    input  logic [LINE_ADDR_W-1:0] host_write_line,
    input  logic [ HOST_TAG_W-1:0] host_write_tag,
    input  logic [HOST_SLOT_W-1:0] host_write_slot,
    output logic                   host_write_done,
    output logic [HOST_SLOT_W-1:0] host_write_done_slot,

    // bias table writes
    input  logic                        table_write_valid,
    output logic                        table_write_ready,
    input  logic [     LINE_ADDR_W-1:0] table_write_line,
    input  logic [TABLE_WORD_IDX_W-1:0] table_write_word,
    input  logic [    TABLE_WORD_W-1:0] table_write_data,
    input  logic                        table_write_context,
    output logic                        table_write_done,
    output logic                        table_write_done_context,

    // writes not yet acknowledged, for the read hazard check
    output logic [    PENDING-1:0]                  pending_valid,
    output logic [    PENDING-1:0][LINE_ADDR_W-1:0] pending_line,
    output logic [    PENDING-1:0][WRITE_SEQ_W-1:0] pending_seq,
    output logic [WRITE_SEQ_W-1:0]                  write_seq,

    // master write channels
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic      [  DEV_AXI_ID_W-1:0] m_axi_awid,
    output logic      [        ADDR_W-1:0] m_axi_awaddr,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    output logic      [DEV_AXI_DATA_W-1:0] m_axi_wdata,
    output logic      [DEV_AXI_STRB_W-1:0] m_axi_wstrb,
    output logic      [DEV_AXI_USER_W-1:0] m_axi_wuser,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    input  logic      [  DEV_AXI_ID_W-1:0] m_axi_bid,
    input  axi_resp_e                      m_axi_bresp,

    // error report of a write response
    output logic                   err_valid,
    output logic [LINE_ADDR_W-1:0] err_line,
    input  logic                   err_taken
);

  localparam int unsigned SLOT_W = $clog2(WRITE_SLOTS);
  localparam int unsigned VICTIM_SLOT_W = $clog2(VICTIM_SLOTS) > 0 ? $clog2(VICTIM_SLOTS) : 1;
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned INDEX_W = (VICTIM_SLOT_W > HOST_TAG_W) ? VICTIM_SLOT_W : HOST_TAG_W;
  localparam int unsigned PUSHERS = BANKS + 2;
  localparam int unsigned PUSH_HOST = BANKS;
  localparam int unsigned PUSH_TABLE = BANKS + 1;
  localparam int unsigned PUSH_IDX_W = $clog2(PUSHERS);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned HOST_HALF_W = 1 + BEAT_W / 8 + BEAT_W;

  typedef struct packed {
    write_source_e          source;
    logic [LINE_ADDR_W-1:0] line;
    logic [INDEX_W-1:0]     index;
    logic [HOST_SLOT_W-1:0] slot;
    logic [WRITE_SEQ_W-1:0] seq;
  } write_entry_t;

  // victim beat 0 and beat 1 arbitration
  logic [BANKS-1:0] beat0_request;
  logic [BANKS-1:0] beat0_grant;
  logic [BANK_W-1:0] beat0_bank;
  logic beat0_any;
  logic [PUSHERS-1:0] push_request;
  logic [PUSHERS-1:0] push_grant;
  logic [PUSH_IDX_W-1:0] push_index;
  logic push_any;
  logic push;
  write_entry_t push_entry;
  logic [BANK_W-1:0] push_bank;

  // queue
  write_entry_t queue[QUEUE_DEPTH];
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic [COUNT_W-1:0] count;
  logic queue_full;
  write_entry_t head_entry;
  logic head_valid;
  logic head_drop;
  logic head_hazard;
  logic issue;
  logic drop;
  logic pop;

  // victim slot state
  logic [VICTIM_SLOTS-1:0] slot_queued;
  logic [VICTIM_SLOTS-1:0] slot_cancelled;
  logic [VICTIM_SLOTS-1:0] slot_poison;

  // writes in flight, by id
  logic [WRITE_SLOTS-1:0] flight_valid;
  write_entry_t flight[WRITE_SLOTS];
  logic [WRITE_SLOTS-1:0][LINE_ADDR_W-1:0] flight_lines;
  logic [SLOT_W-1:0] free_slot;
  logic have_free;

  // issue stage
  logic stage_aw;
  logic stage_w;
  logic stage_free;
  write_source_e stage_source;
  logic stage_poison;
  logic [TABLE_WORD_IDX_W-1:0] stage_word;
  logic [TABLE_WORD_W-1:0] stage_table_data;

  // table write holding register
  logic table_held;
  logic [TABLE_WORD_IDX_W-1:0] table_word;
  logic [TABLE_WORD_W-1:0] table_data;

  // ram read data
  logic [BEAT_W-1:0] victim_read[BEATS_PER_LINE];
  logic [HOST_HALF_W-1:0] host_read[BEATS_PER_LINE];

  // write response stage
  logic b_valid;
  logic [SLOT_W-1:0] b_id;
  logic b_error;
  write_entry_t b_entry;
  logic b_leave;

  // beat 0 goes straight into its ram half
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      beat0_request[b] = victim_valid[b] && !victim_beat[b];
      push_request[b]  = victim_valid[b] && victim_beat[b];
    end
    push_request[PUSH_HOST]  = host_write_valid;
    push_request[PUSH_TABLE] = table_write_valid && !table_held;
  end

  sea_rr_arb #(
      .N(BANKS)
  ) u_beat0_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (beat0_request),
      .advance    (1'b1),
      .grant      (beat0_grant),
      .grant_index(beat0_bank),
      .grant_valid(beat0_any)
  );

  // beat 1, host and table writes share the queue push
  sea_rr_arb #(
      .N(PUSHERS)
  ) u_push_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (push_request),
      .advance    (!queue_full),
      .grant      (push_grant),
      .grant_index(push_index),
      .grant_valid(push_any)
  );

  assign queue_full = (count == COUNT_W'(QUEUE_DEPTH));
  assign push = push_any && !queue_full;
  assign push_bank = BANK_W'(push_index);

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      victim_ready[b] = beat0_grant[b] || (push_grant[b] && !queue_full);
    end
  end
  assign host_write_ready  = push_grant[PUSH_HOST] && !queue_full;
  assign table_write_ready = push_grant[PUSH_TABLE] && !queue_full;

  // queue entry of the push winner
  always_comb begin
    push_entry = '0;
    push_entry.seq = write_seq;
    if (push_index == PUSH_IDX_W'(PUSH_HOST)) begin
      push_entry.source = WSRC_HOST;
      push_entry.line   = host_write_line;
      push_entry.index  = INDEX_W'(host_write_tag);
      push_entry.slot   = host_write_slot;
    end else if (push_index == PUSH_IDX_W'(PUSH_TABLE)) begin
      push_entry.source = WSRC_TABLE;
      push_entry.line   = table_write_line;
      push_entry.slot   = HOST_SLOT_W'(table_write_context);
    end else begin
      push_entry.source = WSRC_VICTIM;
      push_entry.line   = victim_line[push_bank];
      push_entry.index  = INDEX_W'({push_bank, victim_index[push_bank]});
    end
  end

  // victim data rams, one per half line
  for (genvar h = 0; h < BEATS_PER_LINE; h++) begin : g_victim_ram
    logic                     write_enable;
    logic [VICTIM_SLOT_W-1:0] write_address;
    logic [       BEAT_W-1:0] write_data;

    if (h == 0) begin : g_beat0
      assign write_enable  = beat0_any;
      assign write_address = VICTIM_SLOT_W'({beat0_bank, victim_index[beat0_bank]});
      assign write_data    = victim_data[beat0_bank];
    end else begin : g_beat1
      assign write_enable  = push && (push_entry.source == WSRC_VICTIM);
      assign write_address = VICTIM_SLOT_W'(push_entry.index);
      assign write_data    = victim_data[push_bank];
    end

    sea_ram_1r1w #(
        .DEPTH(VICTIM_SLOTS),
        .WIDTH(BEAT_W)
    ) u_ram (
        .clk          (clk),
        .read_enable  (issue),
        .read_address (VICTIM_SLOT_W'(head_entry.index)),
        .read_data    (victim_read[h]),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data)
    );
  end

  // host write data rams, by host tag
  for (genvar h = 0; h < BEATS_PER_LINE; h++) begin : g_host_ram
    sea_ram_1r1w #(
        .DEPTH(HOST_TAGS),
        .WIDTH(HOST_HALF_W)
    ) u_ram (
        .clk          (clk),
        .read_enable  (issue),
        .read_address (HOST_TAG_W'(head_entry.index)),
        .read_data    (host_read[h]),
        .write_enable (host_data_valid && (host_data_beat == 1'(h))),
        .write_address(host_data_tag),
        .write_data   ({host_data_poison, host_data_mask, host_data})
    );
  end

  // queue pointers and entries
  assign head_entry = queue[head];
  assign head_valid = (count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head      <= '0;
      tail      <= '0;
      count     <= '0;
      write_seq <= '0;
    end else begin
      if (push) begin
        tail      <= tail + 1'b1;
        write_seq <= write_seq + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue[tail] <= push_entry;
    end
  end

  // victim slot flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_queued    <= '0;
      slot_cancelled <= '0;
      slot_poison    <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (cancel_valid[b]) begin
          for (int v = 0; v < VICTIM_SLOTS; v++) begin
            if (v == b * VICTIMS_PER_BANK + int'(cancel_index[b]) && slot_queued[v]) begin
              slot_cancelled[v] <= 1'b1;
            end
          end
        end
      end
      if (beat0_any) begin
        slot_poison[VICTIM_SLOT_W'({
          beat0_bank, victim_index[beat0_bank]
        })] <= victim_poison[beat0_bank];
      end
      if (push && push_entry.source == WSRC_VICTIM) begin
        slot_queued[VICTIM_SLOT_W'(push_entry.index)] <= 1'b1;
        slot_cancelled[VICTIM_SLOT_W'(push_entry.index)] <= 1'b0;
        if (victim_poison[push_bank]) begin
          slot_poison[VICTIM_SLOT_W'(push_entry.index)] <= 1'b1;
        end
      end
      if (pop && head_entry.source == WSRC_VICTIM) begin
        slot_queued[VICTIM_SLOT_W'(head_entry.index)] <= 1'b0;
      end
    end
  end

  // head: drop if cancelled, else wait for the line's write in flight
  assign head_drop = (head_entry.source == WSRC_VICTIM) &&
      slot_cancelled[VICTIM_SLOT_W'(head_entry.index)];

  always_comb begin
    head_hazard = 1'b0;
    for (int s = 0; s < WRITE_SLOTS; s++) begin
      flight_lines[s] = flight[s].line;
      head_hazard |= flight_valid[s] && (flight_lines[s] == head_entry.line);
    end
  end

  always_comb begin
    free_slot = '0;
    have_free = 1'b0;
    for (int s = WRITE_SLOTS - 1; s >= 0; s--) begin
      if (!flight_valid[s]) begin
        free_slot = SLOT_W'(s);
        have_free = 1'b1;
      end
    end
  end

  assign stage_free = (!stage_aw || m_axi_awready) && (!stage_w || m_axi_wready);

  // one done per cycle to the banks, the write response first
  assign issue = head_valid && !head_drop && !head_hazard && have_free && stage_free;
  assign drop = head_valid && head_drop && !(b_valid && b_entry.source == WSRC_VICTIM);
  assign pop = issue || drop;

  // issue stage holds aw and w until each is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_aw <= 1'b0;
      stage_w  <= 1'b0;
    end else if (issue) begin
      stage_aw <= 1'b1;
      stage_w  <= 1'b1;
    end else begin
      if (m_axi_awready) begin
        stage_aw <= 1'b0;
      end
      if (m_axi_wready) begin
        stage_w <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      m_axi_awid       <= DEV_AXI_ID_W'(free_slot);
      m_axi_awaddr     <= {head_entry.line, LINE_OFF_W'(0)};
      stage_source     <= head_entry.source;
      stage_poison     <= slot_poison[VICTIM_SLOT_W'(head_entry.index)];
      stage_word       <= table_word;
      stage_table_data <= table_data;
    end
  end

  // table write data waits here until its queue entry issues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_held <= 1'b0;
    end else if (table_write_valid && table_write_ready) begin
      table_held <= 1'b1;
    end else if (issue && head_entry.source == WSRC_TABLE) begin
      table_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (table_write_valid && table_write_ready) begin
      table_word <= table_write_word;
      table_data <= table_write_data;
    end
  end

  assign m_axi_awvalid = stage_aw;
  assign m_axi_wvalid  = stage_w;

  // write data by source
  always_comb begin
    unique case (stage_source)
      WSRC_HOST: begin
        m_axi_wdata = {host_read[1][BEAT_W-1:0], host_read[0][BEAT_W-1:0]};
        m_axi_wstrb = {host_read[1][BEAT_W+:BEAT_W/8], host_read[0][BEAT_W+:BEAT_W/8]};
        m_axi_wuser = host_read[1][HOST_HALF_W-1] || host_read[0][HOST_HALF_W-1];
      end
      WSRC_TABLE: begin
        m_axi_wdata = {(LINE_W / TABLE_WORD_W) {stage_table_data}};
        m_axi_wstrb = DEV_AXI_STRB_W'({TABLE_WORD_BYTES{1'b1}}) << (stage_word * TABLE_WORD_BYTES);
        m_axi_wuser = 1'b0;
      end
      default: begin
        m_axi_wdata = {victim_read[1], victim_read[0]};
        m_axi_wstrb = '1;
        m_axi_wuser = stage_poison;
      end
    endcase
  end

  // writes in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      if (b_valid && b_leave) begin
        flight_valid[b_id] <= 1'b0;
      end
      if (issue) begin
        flight_valid[free_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      flight[free_slot] <= head_entry;
    end
  end

  // write response stage
  assign b_entry = flight[b_id];
  assign b_leave = !b_error || err_taken;
  // no response is taken while in reset
  assign m_axi_bready = rst_n && (!b_valid || b_leave);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (m_axi_bready) begin
      b_valid <= m_axi_bvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id    <= SLOT_W'(m_axi_bid);
      b_error <= m_axi_bresp[1];
    end
  end

  assign err_valid = b_valid && b_error;
  assign err_line  = b_entry.line;

  // completions
  always_comb begin
    victim_done              = '0;
    victim_done_index        = '0;
    victim_done_cancelled    = 1'b0;
    host_write_done          = 1'b0;
    host_write_done_slot     = b_entry.slot;
    table_write_done         = 1'b0;
    table_write_done_context = b_entry.slot[0];
    if (b_valid && b_leave) begin
      unique case (b_entry.source)
        WSRC_HOST:  host_write_done = 1'b1;
        WSRC_TABLE: table_write_done = 1'b1;
        default: begin
          victim_done[BANK_W'(b_entry.index>>VICTIM_IDX_W)] = 1'b1;
          victim_done_index = VICTIM_IDX_W'(b_entry.index);
        end
      endcase
    end else if (drop) begin
      victim_done[BANK_W'(head_entry.index>>VICTIM_IDX_W)] = 1'b1;
      victim_done_index = VICTIM_IDX_W'(head_entry.index);
      victim_done_cancelled = 1'b1;
    end
  end

  // pending writes: queued ones, then those in flight
  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      pending_valid[q] = (COUNT_W'(PTR_W'(q - int'(head))) < count);
      pending_line[q]  = queue[q].line;
      pending_seq[q]   = queue[q].seq;
    end
    for (int s = 0; s < WRITE_SLOTS; s++) begin
      pending_valid[QUEUE_DEPTH+s] = flight_valid[s];
      pending_line[QUEUE_DEPTH+s]  = flight[s].line;
      pending_seq[QUEUE_DEPTH+s]   = flight[s].seq;
    end
  end

endmodule
