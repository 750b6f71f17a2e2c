module sea_devmem_read
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter int unsigned BANKS       = 4,
    parameter int unsigned READ_SLOTS  = 32,
    parameter int unsigned QUEUE_DEPTH = 16,
    parameter int unsigned PENDING     = 48
) (
    input logic clk,
    input logic rst_n,

    // fill reads, lines already device memory offsets
    input  logic [     BANKS-1:0]                  fill_read_valid,
    output logic [     BANKS-1:0]                  fill_read_ready,
    input  logic [     BANKS-1:0][LINE_ADDR_W-1:0] fill_read_line,
    input  logic [     BANKS-1:0][ MSHR_IDX_W-1:0] fill_read_mshr,
    output logic [     BANKS-1:0]                  fill_valid,
    input  logic [     BANKS-1:0]                  fill_ready,
    output logic                                   fill_beat,
    output logic [MSHR_IDX_W-1:0]                  fill_mshr,
    output logic                                   fill_poison,
    output logic [    BEAT_W-1:0]                  fill_data,

    // host reads; a read outside the window returns poison without a master read
    input  logic                        host_read_valid,
    output logic                        host_read_ready,
    input  logic      [LINE_ADDR_W-1:0] host_read_line,
    input  logic      [ HOST_TAG_W-1:0] host_read_tag,
    input  logic      [HOST_SLOT_W-1:0] host_read_slot,
    input  logic                        host_read_outside,
    output logic                        host_data_valid,
    input  logic                        host_data_ready,
    output d2h_data_t                   host_data,
    output logic                        host_read_done,
    output logic      [HOST_SLOT_W-1:0] host_read_done_slot,

    // bias table reads
    input  logic                   table_read_valid,
    output logic                   table_read_ready,
    input  logic [LINE_ADDR_W-1:0] table_read_line,
    output logic                   table_data_valid,
    output logic                   table_data_error,
    output logic [     LINE_W-1:0] table_data,

    // writes not yet acknowledged
    input logic [    PENDING-1:0]                  pending_valid,
    input logic [    PENDING-1:0][LINE_ADDR_W-1:0] pending_line,
    input logic [    PENDING-1:0][WRITE_SEQ_W-1:0] pending_seq,
    input logic [WRITE_SEQ_W-1:0]                  write_seq,

    // master read channels
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,
    output logic      [  DEV_AXI_ID_W-1:0] m_axi_arid,
    output logic      [        ADDR_W-1:0] m_axi_araddr,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready,
    input  logic      [  DEV_AXI_ID_W-1:0] m_axi_rid,
    input  logic      [DEV_AXI_DATA_W-1:0] m_axi_rdata,
    input  axi_resp_e                      m_axi_rresp,
    input  logic      [DEV_AXI_USER_W-1:0] m_axi_ruser,

    // error report of a read response
    output logic                   err_valid,
    output logic [LINE_ADDR_W-1:0] err_line,
    input  logic                   err_taken
);

  localparam int unsigned SLOT_W = $clog2(READ_SLOTS);
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned PUSHERS = BANKS + 2;
  localparam int unsigned PUSH_HOST = BANKS;
  localparam int unsigned PUSH_TABLE = BANKS + 1;
  localparam int unsigned PUSH_IDX_W = $clog2(PUSHERS);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned INDEX_W = (MSHR_IDX_W > HOST_TAG_W) ? MSHR_IDX_W : HOST_TAG_W;

  typedef struct packed {
    read_source_e           source;
    logic [LINE_ADDR_W-1:0] line;
    logic [BANK_W-1:0]      bank;
    logic [INDEX_W-1:0]     index;
    logic [HOST_SLOT_W-1:0] slot;
    logic                   outside;
    logic [WRITE_SEQ_W-1:0] seq;
  } read_entry_t;

  // queue push
  logic [PUSHERS-1:0] push_request;
  logic [PUSHERS-1:0] push_grant;
  logic [PUSH_IDX_W-1:0] push_index;
  logic push_any;
  logic push;
  read_entry_t push_entry;
  logic [BANK_W-1:0] push_bank;

  // queue
  read_entry_t queue[QUEUE_DEPTH];
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic [COUNT_W-1:0] count;
  logic queue_full;
  read_entry_t head_entry;
  logic head_valid;
  logic head_hazard;
  logic issue;
  logic fake;
  logic pop;

  // reads in flight, by id
  logic [READ_SLOTS-1:0] flight_valid;
  read_entry_t flight[READ_SLOTS];
  logic [SLOT_W-1:0] free_slot;
  logic have_free;

  // read data stage, drained as beats
  logic stage_valid;
  read_entry_t stage_entry;
  logic stage_poison;
  logic stage_error;
  logic stage_logs;
  logic stage_beat;
  logic [LINE_W-1:0] stage_data;
  logic stage_reported;
  logic stage_last;
  logic stage_go;
  logic stage_leave;
  logic r_take;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      push_request[b] = fill_read_valid[b];
    end
    push_request[PUSH_HOST]  = host_read_valid;
    push_request[PUSH_TABLE] = table_read_valid;
  end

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
      fill_read_ready[b] = push_grant[b] && !queue_full;
    end
  end
  assign host_read_ready  = push_grant[PUSH_HOST] && !queue_full;
  assign table_read_ready = push_grant[PUSH_TABLE] && !queue_full;

  // a write pushed in the same cycle counts as earlier
  always_comb begin
    push_entry = '0;
    push_entry.seq = write_seq + 1'b1;
    if (push_index == PUSH_IDX_W'(PUSH_HOST)) begin
      push_entry.source  = RSRC_HOST;
      push_entry.line    = host_read_line;
      push_entry.index   = INDEX_W'(host_read_tag);
      push_entry.slot    = host_read_slot;
      push_entry.outside = host_read_outside;
    end else if (push_index == PUSH_IDX_W'(PUSH_TABLE)) begin
      push_entry.source = RSRC_TABLE;
      push_entry.line   = table_read_line;
    end else begin
      push_entry.source = RSRC_FILL;
      push_entry.line   = fill_read_line[push_bank];
      push_entry.bank   = push_bank;
      push_entry.index  = INDEX_W'(fill_read_mshr[push_bank]);
    end
  end

  assign head_entry = queue[head];
  assign head_valid = (count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) begin
        tail <= tail + 1'b1;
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

  // the head waits for every earlier write to its line
  always_comb begin
    head_hazard = 1'b0;
    for (int p = 0; p < PENDING; p++) begin
      head_hazard |= pending_valid[p] && (pending_line[p] == head_entry.line) &&
          (WRITE_SEQ_W'(head_entry.seq - pending_seq[p] - 1'b1) < WRITE_SEQ_W'(2 ** (WRITE_SEQ_W - 1)));
    end
  end

  always_comb begin
    free_slot = '0;
    have_free = 1'b0;
    for (int s = READ_SLOTS - 1; s >= 0; s--) begin
      if (!flight_valid[s]) begin
        free_slot = SLOT_W'(s);
        have_free = 1'b1;
      end
    end
  end

  // a read outside the window enters the data stage when no master data does
  assign issue = head_valid && !head_entry.outside && !head_hazard && have_free &&
      (!m_axi_arvalid || m_axi_arready);
  assign fake = head_valid && head_entry.outside && (!stage_valid || stage_leave) && !m_axi_rvalid;
  assign pop = issue || fake;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (issue) begin
      m_axi_arvalid <= 1'b1;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      m_axi_arid   <= DEV_AXI_ID_W'(free_slot);
      m_axi_araddr <= {head_entry.line, LINE_OFF_W'(0)};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      if (r_take) begin
        flight_valid[SLOT_W'(m_axi_rid)] <= 1'b0;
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

  // data stage
  // no response is taken while in reset
  assign m_axi_rready = rst_n && (!stage_valid || stage_leave);
  assign r_take = m_axi_rvalid && m_axi_rready;

  always_comb begin
    unique case (stage_entry.source)
      RSRC_TABLE: stage_last = 1'b1;
      RSRC_HOST:  stage_last = stage_beat && host_data_ready;
      default:    stage_last = stage_beat && fill_ready[stage_entry.bank];
    endcase
  end
  // an error response is logged before any beat leaves. a table read's error is logged by the
  // bias cache as ERR_BIAS_TABLE, so it is one event and not also ERR_DECODE here
  assign stage_logs = stage_error && stage_entry.source != RSRC_TABLE;
  assign stage_go = stage_valid && (!stage_logs || stage_reported || err_taken);
  assign stage_leave = stage_go && stage_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else if (r_take || fake) begin
      stage_valid <= 1'b1;
    end else if (stage_leave) begin
      stage_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      stage_entry  <= flight[SLOT_W'(m_axi_rid)];
      stage_data   <= m_axi_rdata;
      stage_error  <= m_axi_rresp[1];
      stage_poison <= m_axi_ruser[0] || m_axi_rresp[1];
    end else if (fake) begin
      stage_entry  <= head_entry;
      stage_data   <= '0;
      stage_error  <= 1'b0;
      stage_poison <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_beat     <= 1'b0;
      stage_reported <= 1'b0;
    end else if (r_take || fake) begin
      stage_beat     <= 1'b0;
      stage_reported <= 1'b0;
    end else if (stage_valid) begin
      if (err_taken) begin
        stage_reported <= 1'b1;
      end
      if (stage_go && (stage_entry.source == RSRC_FILL ? fill_ready[stage_entry.bank]
                                                        : host_data_ready)) begin
        stage_beat <= 1'b1;
      end
    end
  end

  assign err_valid = stage_valid && stage_logs && !stage_reported;
  assign err_line  = stage_entry.line;

  // fill beats, beat 0 in the first cycle
  always_comb begin
    fill_valid = '0;
    if (stage_go && stage_entry.source == RSRC_FILL) begin
      fill_valid[stage_entry.bank] = 1'b1;
    end
  end
  assign fill_beat   = stage_beat;
  assign fill_mshr   = MSHR_IDX_W'(stage_entry.index);
  assign fill_poison = stage_poison;
  assign fill_data   = stage_beat ? stage_data[BEAT_W+:BEAT_W] : stage_data[BEAT_W-1:0];

  // host read data beats
  always_comb begin
    host_data        = '0;
    host_data.kind   = DDATA_HOST_RD;
    host_data.tag    = LINK_TAG_W'(stage_entry.index);
    host_data.beat   = stage_beat;
    host_data.poison = stage_poison;
    host_data.data   = stage_beat ? stage_data[BEAT_W+:BEAT_W] : stage_data[BEAT_W-1:0];
  end
  assign host_data_valid     = stage_go && stage_entry.source == RSRC_HOST;
  assign host_read_done      = stage_leave && stage_entry.source == RSRC_HOST;
  assign host_read_done_slot = stage_entry.slot;

  assign table_data_valid    = stage_leave && stage_entry.source == RSRC_TABLE;
  assign table_data_error    = stage_poison;
  assign table_data          = stage_data;

endmodule
