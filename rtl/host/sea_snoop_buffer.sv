module sea_snoop_buffer
  import sea_pkg::*;
#(
    parameter  int unsigned BANKS        = 4,
    localparam int unsigned ENTRIES      = H2D_SNP_CREDITS,
    localparam int unsigned INDEX_W      = $clog2(ENTRIES),
    localparam int unsigned HELD_W       = $clog2(ENTRIES + 1),
    localparam int unsigned BANK_SEL_W   = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned SNP_OPCODE_W = $bits(h2d_snp_op_e),
    localparam int unsigned SNP_IDS      = 2 ** SNP_ID_W
) (
    input logic clk,
    input logic rst_n,
    input logic ingress_open,

    // link, host to device snoops
    input  logic                    h2d_snp_valid,
    input  logic [SNP_OPCODE_W-1:0] h2d_snp_opcode,
    input  logic [    SNP_ID_W-1:0] h2d_snp_id,
    input  logic                    h2d_snp_grant_pending,
    input  logic [  LINK_TAG_W-1:0] h2d_snp_grant_tag,
    input  logic [ LINE_ADDR_W-1:0] h2d_snp_line,
    output logic                    h2d_snp_credit,

    // banks
    output logic     [BANKS-1:0] bank_snp_valid,
    input  logic     [BANKS-1:0] bank_snp_ready,
    output h2d_snp_t             bank_snp      [BANKS],

    // answer headers and last snoop data beats taken for the wire
    input logic                answer_sent,
    input logic [SNP_ID_W-1:0] answer_sent_id,
    input logic                answer_sent_data,
    input logic                snoop_last_sent,
    input logic [SNP_ID_W-1:0] snoop_last_id,

    // snoop beyond the credits, dropped
    output logic                   overrun_error,
    output logic [LINE_ADDR_W-1:0] overrun_line,

    // checker view
    output logic [HELD_W-1:0]             held,
    output logic [ BANKS-1:0]             queue_ready,
    output logic [ BANKS-1:0][HELD_W-1:0] queue_count
);

  logic                      in_valid;
  h2d_snp_t                  in_snp;
  logic     [BANK_SEL_W-1:0] in_bank;
  logic                      accept;

  h2d_snp_t                  storage        [ENTRIES];
  logic     [   ENTRIES-1:0] free;
  logic     [   ENTRIES-1:0] alloc_mask;
  logic     [   INDEX_W-1:0] alloc_index;
  logic     [   ENTRIES-1:0] release_mask;

  logic     [   INDEX_W-1:0] queue_head     [  BANKS];

  logic     [    HELD_W-1:0] pending;
  logic                      credit_pulse;
  logic     [           1:0] answers_done;

  logic     [   SNP_IDS-1:0] header_waiting;
  logic     [   SNP_IDS-1:0] data_ahead;
  logic                      same_id;
  logic                      header_done;
  logic                      beat_done;

  // input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= h2d_snp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (h2d_snp_valid) begin
      in_snp.op            <= h2d_snp_op_e'(h2d_snp_opcode);
      in_snp.id            <= h2d_snp_id;
      in_snp.grant_pending <= h2d_snp_grant_pending;
      in_snp.grant_tag     <= link_tag_t'(h2d_snp_grant_tag);
      in_snp.line          <= h2d_snp_line;
    end
  end

  if (BANKS > 1) begin : g_bank_select
    assign in_bank = in_snp.line[BANK_SEL_W-1:0];
  end else begin : g_single_bank
    assign in_bank = '0;
  end

  // one entry per snoop credit, overrun only past the credits
  assign accept        = in_valid && ingress_open && (held != HELD_W'(ENTRIES));
  assign overrun_error = in_valid && ingress_open && (held == HELD_W'(ENTRIES));
  assign overrun_line  = in_snp.line;

  // lowest free entry
  assign alloc_mask    = free & (~free + 1'b1);

  always_comb begin
    alloc_index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      alloc_index |= alloc_mask[i] ? INDEX_W'(i) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free <= '1;
    end else begin
      free <= (free & ~(accept ? alloc_mask : '0)) | release_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      storage[alloc_index] <= in_snp;
    end
  end

  // a queue per bank to avoid head-of-line blocking
  for (genvar b = 0; b < BANKS; b++) begin : g_queue
    sea_fifo #(
        .T    (logic [INDEX_W-1:0]),
        .DEPTH(ENTRIES)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (accept && (in_bank == BANK_SEL_W'(b))),
        .in_ready (queue_ready[b]),
        .in_data  (alloc_index),
        .out_valid(bank_snp_valid[b]),
        .out_ready(bank_snp_ready[b]),
        .out_data (queue_head[b]),
        .count    (queue_count[b])
    );

    assign bank_snp[b] = storage[queue_head[b]];
  end

  always_comb begin
    release_mask = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_snp_valid[b] && bank_snp_ready[b]) begin
        release_mask[queue_head[b]] = 1'b1;
      end
    end
  end

  // an answer is complete when its header and, with data, its last beat are taken
  assign same_id = answer_sent && snoop_last_sent && (snoop_last_id == answer_sent_id);
  assign header_done = answer_sent && (!answer_sent_data || data_ahead[answer_sent_id] || same_id);
  assign beat_done = snoop_last_sent && header_waiting[snoop_last_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_waiting <= '0;
      data_ahead     <= '0;
    end else begin
      if (answer_sent && answer_sent_data && !header_done) begin
        header_waiting[answer_sent_id] <= 1'b1;
      end
      if (beat_done) begin
        header_waiting[snoop_last_id] <= 1'b0;
      end
      if (snoop_last_sent && !header_waiting[snoop_last_id] && !same_id) begin
        data_ahead[snoop_last_id] <= 1'b1;
      end
      if (header_done && answer_sent_data) begin
        data_ahead[answer_sent_id] <= 1'b0;
      end
    end
  end

  // credits go back one a cycle, as answers complete
  assign answers_done = {1'b0, header_done} + {1'b0, beat_done};
  assign credit_pulse = (pending != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending        <= '0;
      held           <= '0;
      h2d_snp_credit <= 1'b0;
    end else begin
      pending        <= pending + HELD_W'(answers_done) - HELD_W'(credit_pulse);
      held           <= held + HELD_W'(accept) - HELD_W'(credit_pulse);
      h2d_snp_credit <= credit_pulse;
    end
  end

endmodule
